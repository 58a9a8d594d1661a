[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top ihn_snoop_formal ihn_cfg_formal.sv ihn_pkg.sv ihn_fifo.sv ihn_first_set.sv ihn_rr_arb.sv ihn_snoop.sv ihn_snoop_formal.sv
prep -top ihn_snoop_formal

[files]
formal/ihn_cfg_formal.sv
rtl/ihn_pkg.sv
rtl/lib/ihn_fifo.sv
rtl/lib/ihn_first_set.sv
rtl/lib/ihn_rr_arb.sv
rtl/slice/ihn_snoop.sv
formal/ihn_snoop_formal.sv
