[tasks]
prove_full prove
prove_small prove small
cover_small small

[options]
prove: mode prove
prove: depth 6
cover_small: mode cover
cover_small: depth 24
cover_small: skip 20

[engines]
prove: smtbmc bitwuzla
cover_small: smtbmc yices

[script]
small: read_slang --top bdl_timebase_formal -G LOW_W=8 -G MIN_LEAD=4 bdl_pkg.sv bdl_timebase.sv bdl_timebase_formal.sv
prove_full: read_slang --top bdl_timebase_formal bdl_pkg.sv bdl_timebase.sv bdl_timebase_formal.sv
prep -top bdl_timebase_formal

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_timebase.sv
bdl_timebase_formal.sv
