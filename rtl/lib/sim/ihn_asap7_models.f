rtl/lib/sim/ihn_fakeregfile_model.sv
rtl/lib/sim/fakeregfile_128x64.sv
rtl/lib/sim/fakeregfile_64x64.sv
rtl/lib/sim/fakeregfile_32x46.sv
