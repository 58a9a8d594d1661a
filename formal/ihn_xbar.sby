[tasks]
requests
inbound
outbound
back_to_back

[options]
mode prove

[engines]
abc pdr

[script]
requests: read_slang --top ihn_xbar_formal -D IHN_FORMAL_REQ ihn_cfg_formal.sv ihn_pkg.sv ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_xbar_merge.sv ihn_xbar.sv ihn_xbar_formal.sv
inbound: read_slang --top ihn_xbar_formal -D IHN_FORMAL_IN ihn_cfg_formal.sv ihn_pkg.sv ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_xbar_merge.sv ihn_xbar.sv ihn_xbar_formal.sv
outbound: read_slang --top ihn_xbar_formal -D IHN_FORMAL_OUT ihn_cfg_formal.sv ihn_pkg.sv ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_xbar_merge.sv ihn_xbar.sv ihn_xbar_formal.sv
back_to_back: read_slang --top ihn_xbar_formal -D IHN_FORMAL_OUT -D IHN_FORMAL_BACK_TO_BACK ihn_cfg_formal.sv ihn_pkg.sv ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_xbar_merge.sv ihn_xbar.sv ihn_xbar_formal.sv
prep -top ihn_xbar_formal

[files]
formal/ihn_cfg_formal.sv
rtl/ihn_pkg.sv
rtl/lib/ihn_fifo.sv
rtl/lib/ihn_first_set.sv
rtl/lib/ihn_rr_arb.sv
rtl/port/ihn_xbar_merge.sv
rtl/port/ihn_xbar.sv
formal/ihn_xbar_formal.sv
