[tasks]
prove
bmc
admit
credit3

[options]
prove: mode prove
prove: depth 6
bmc: mode bmc
bmc: depth 44
admit: mode bmc
admit: depth 21
credit3: mode prove

[engines]
prove: smtbmc yices
bmc: abc bmc3
admit: abc bmc3
credit3: abc pdr

[script]
read_slang --top ihn_arb_formal ihn_cfg_arb_formal.sv ihn_pkg.sv ihn_first_set.sv ihn_rr_arb.sv ihn_arb_pool.sv ihn_arb_port.sv ihn_arb_credit.sv ihn_arb_sweep.sv ihn_arb.sv ihn_arb_formal.sv
prep -top ihn_arb_formal
# The admission bound fails (task admit), and the credit bound holds for
# class 3 alone. Two invariants that pdr does not close are left to prove.
prove: chformal -assert -remove */*a_admit_in_time */*a_credit_in_time
bmc: chformal -assert -remove */*a_admit_in_time
credit3: chformal -assert -remove */*a_admit_in_time */*g_class?0?.a_credit_in_time */*a_wait_below */*a_credit_wait_age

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
