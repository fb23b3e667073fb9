# The skew loop is not built and bdl_loop ties loop_trim_cmd_valid low, so
# the port is tied the same way on both sides before the compare.
[gold]
read_slang --top bdl_trim ../../../rtl/bdl_pkg.sv ../../../rtl/bdl_trim.sv
prep -top bdl_trim
delete -port bdl_trim/loop_trim_cmd_valid
cd bdl_trim
connect -set loop_trim_cmd_valid 1'b0
cd ..
opt -full

[gate]
read_slang --top bdl_trim rtl/bdl_pkg.sv rtl/bdl_trim.sv
prep -top bdl_trim
delete -port bdl_trim/loop_trim_cmd_valid
cd bdl_trim
connect -set loop_trim_cmd_valid 1'b0
cd ..
opt -full

[strategy basic]
use sat
depth 5
