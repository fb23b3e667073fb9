[tasks]
snap_prove_corrector prove
snap_prove_trim_only prove trim_only
snap_cover cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
~trim_only: read_slang --top bdl_snap_formal bdl_pkg.sv bdl_snap.sv bdl_snap_formal.sv
trim_only: read_slang --top bdl_snap_formal -G TRIM_ONLY=1 bdl_pkg.sv bdl_snap.sv bdl_snap_formal.sv
prep -top bdl_snap_formal

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_snap.sv
bdl_snap_formal.sv
