[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top ihn_hazard_formal ihn_cfg_formal.sv ihn_pkg.sv ihn_hazard.sv ihn_hazard_formal.sv
prep -top ihn_hazard_formal

[files]
formal/ihn_cfg_formal.sv
rtl/ihn_pkg.sv
rtl/slice/ihn_hazard.sv
formal/ihn_hazard_formal.sv
