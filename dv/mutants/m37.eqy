# The buffer macro is a black box whose port is compared with the write data
# masked to the write cycles (dv/mutants/fakeram_write_port.sv), because the
# mutant only changes write_data on cycles that do not write.
[options]
insbuf off

[gold]
read_slang --top bdl_snap --blackboxed-module fakeram7_256x256_array ../../../rtl/bdl_pkg.sv ../../../rtl/bdl_snap.sv ../../../rtl/bdl_ram_sp.sv ../../../dv/mutants/fakeram_write_port.sv
prep -top bdl_snap
flatten

[gate]
read_slang --top bdl_snap --blackboxed-module fakeram7_256x256_array rtl/bdl_pkg.sv rtl/bdl_snap.sv rtl/bdl_ram_sp.sv dv/mutants/fakeram_write_port.sv
prep -top bdl_snap
flatten

# write_data and its aliases differ between the copies, and the partition
# that compares the masked write data also holds write_valid and the load
# decision, so that a write is traced back to the load of its data.
[match *]
gold-nomatch write_data
gold-nomatch fire
gold-nomatch load
gold-nomatch u_ram.ram_write_data
gold-nomatch u_ram.ram_write
gold-nomatch /.*u_macro.we_in/
gold-nomatch /.*u_macro.wd_in/

[collect *]
group /^(write_valid|.*wd_gated)$/

# The write partition is proved by temporal induction of length 1
[strategy comb]
use sat
depth 1

[strategy seq]
use sby
depth 3
engine smtbmc bitwuzla
