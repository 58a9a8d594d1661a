[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top ihn_cport_credit_formal ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_cport_tx.sv ihn_cport_rx.sv ihn_cport_credit_formal.sv
cover: read_slang --top ihn_cport_credit_formal -G CREDIT_W=3 ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_cport_tx.sv ihn_cport_rx.sv ihn_cport_credit_formal.sv
prep -top ihn_cport_credit_formal

[files]
rtl/lib/ihn_fifo.sv
rtl/lib/ihn_first_set.sv
rtl/lib/ihn_rr_arb.sv
rtl/port/ihn_cport_tx.sv
rtl/port/ihn_cport_rx.sv
formal/ihn_cport_credit_formal.sv
