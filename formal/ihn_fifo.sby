[tasks]
depth2
depth3
depth4
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 12

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
depth2: read_slang --top ihn_fifo_formal -G DEPTH=2 ihn_fifo.sv ihn_fifo_formal.sv
depth3: read_slang --top ihn_fifo_formal -G DEPTH=3 ihn_fifo.sv ihn_fifo_formal.sv
depth4: read_slang --top ihn_fifo_formal -G DEPTH=4 ihn_fifo.sv ihn_fifo_formal.sv
cover: read_slang --top ihn_fifo_formal -G DEPTH=3 ihn_fifo.sv ihn_fifo_formal.sv
prep -top ihn_fifo_formal

[files]
rtl/lib/ihn_fifo.sv
formal/ihn_fifo_formal.sv
