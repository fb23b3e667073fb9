[tasks]
prove_handover prove
cover_handover

[options]
prove: mode prove
prove: depth 1
cover_handover: mode cover
cover_handover: depth 44
cover_handover: skip 36

[engines]
prove: smtbmc yices
cover_handover: smtbmc yices

[script]
read_slang --top bdl_trim_formal bdl_pkg.sv bdl_skewfir_csa.sv bdl_skewfir_lane.sv bdl_trim_seek.sv bdl_trim.sv bdl_trim_formal.sv
prep -top bdl_trim_formal

[files]
../../rtl/bdl_pkg.sv
../../rtl/bdl_skewfir_csa.sv
../../rtl/bdl_skewfir_lane.sv
../../rtl/bdl_trim_seek.sv
../../rtl/bdl_trim.sv
bdl_trim_formal.sv
