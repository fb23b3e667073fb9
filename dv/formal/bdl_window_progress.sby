[tasks]
window_prove prove
window_cover cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top bdl_window_formal bdl_pkg.sv bdl_loop_seq.sv bdl_window_formal.sv
prep -top bdl_window_formal

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_loop_seq.sv
bdl_window_formal.sv
