[options]
insbuf off

[gold]
read_slang --top bdl_timebase ../../../rtl/bdl_pkg.sv ../../../rtl/bdl_timebase.sv
prep -top bdl_timebase

[gate]
read_slang --top bdl_timebase rtl/bdl_pkg.sv rtl/bdl_timebase.sv
prep -top bdl_timebase

# The two copies of remaining_low_zero differ out of reset, so the flag is
# left unmatched, and the partition that reads it also holds armed, so that
# the induction knows the flag was loaded when the commit was armed.
[match *]
gold-nomatch remaining_low_zero

[collect *]
group /^(armed|remaining_high|remaining_high_zero)$/

[strategy comb]
use sat
depth 1

# The armed partition is proved by k-induction of depth 3
[strategy seq]
use sby
depth 3
engine smtbmc bitwuzla
