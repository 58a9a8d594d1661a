[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 18
prove: mode prove
prove: depth 32

[engines]
bmc: abc bmc3
prove: smtbmc yices

[script]
read_slang --top ihn_arb_formal ihn_cfg_arb_formal.sv ihn_pkg.sv ihn_first_set.sv ihn_rr_arb.sv ihn_arb_pool.sv ihn_arb_port.sv ihn_arb_credit.sv ihn_arb_sweep.sv ihn_arb.sv ihn_arb_formal.sv
prep -top ihn_arb_formal

[files]
formal/ihn_cfg_arb_formal.sv
rtl/ihn_pkg.sv
rtl/lib/ihn_first_set.sv
rtl/lib/ihn_rr_arb.sv
rtl/slice/ihn_arb_pool.sv
rtl/slice/ihn_arb_port.sv
rtl/slice/ihn_arb_credit.sv
rtl/slice/ihn_arb_sweep.sv
rtl/slice/ihn_arb.sv
formal/ihn_arb_formal.sv
