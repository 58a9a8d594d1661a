[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ihn_hazard_formal ihn_cfg_formal.sv ihn_pkg.sv ihn_trk_pkg.sv ihn_rr_arb.sv ihn_first_set.sv ihn_hazard.sv ihn_hazard_formal.sv
prep -top ihn_hazard_formal

[files]
formal/ihn_cfg_formal.sv
rtl/ihn_pkg.sv
rtl/slice/ihn_trk_pkg.sv
rtl/lib/ihn_rr_arb.sv
rtl/lib/ihn_first_set.sv
rtl/slice/ihn_hazard.sv
formal/ihn_hazard_formal.sv
