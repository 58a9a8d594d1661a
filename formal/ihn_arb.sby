[tasks]
prove
credit
admit

[options]
prove: mode prove
prove: depth 6
credit: mode prove
admit: mode bmc
admit: depth 36

[engines]
prove: smtbmc yices
credit: abc pdr
admit: abc bmc3

[script]
read_slang --top ihn_arb_formal ihn_cfg_arb_formal.sv ihn_pkg.sv ihn_first_set.sv ihn_rr_arb.sv ihn_arb_pool.sv ihn_arb_port.sv ihn_arb_credit.sv ihn_arb_sweep.sv ihn_arb.sv ihn_arb_formal.sv
prep -top ihn_arb_formal
# The bounds are not inductive. The credit bound closes by pdr, and the
# admission bound is shown to a depth. Two invariants that pdr does not close
# are left to prove.
prove: chformal -assert -remove */*a_admit_in_time */*a_credit_in_time
credit: chformal -assert -remove */*a_admit_in_time */*a_wait_below */*a_credit_wait_age
admit: chformal -assert -remove */*a_credit_in_time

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
