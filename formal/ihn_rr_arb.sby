[tasks]
size2
size3
size4
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 10

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
size2: read_slang --top ihn_rr_arb_formal -G N=2 ihn_first_set.sv ihn_rr_arb.sv ihn_rr_arb_formal.sv
size3: read_slang --top ihn_rr_arb_formal -G N=3 ihn_first_set.sv ihn_rr_arb.sv ihn_rr_arb_formal.sv
size4: read_slang --top ihn_rr_arb_formal -G N=4 ihn_first_set.sv ihn_rr_arb.sv ihn_rr_arb_formal.sv
cover: read_slang --top ihn_rr_arb_formal -G N=4 ihn_first_set.sv ihn_rr_arb.sv ihn_rr_arb_formal.sv
prep -top ihn_rr_arb_formal

[files]
rtl/lib/ihn_first_set.sv
rtl/lib/ihn_rr_arb.sv
formal/ihn_rr_arb_formal.sv
