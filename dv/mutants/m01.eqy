[options]
insbuf off

[gold]
read_slang --top bdl_egress ../../../rtl/bdl_pkg.sv ../../../rtl/bdl_egress.sv
prep -top bdl_egress

[gate]
read_slang --top bdl_egress rtl/bdl_pkg.sv rtl/bdl_egress.sv
prep -top bdl_egress

[strategy basic]
use sat
depth 5
