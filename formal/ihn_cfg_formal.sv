// Build constants of the proofs: the smallest sizes that still show the behaviour.
package ihn_cfg_pkg;

  localparam int unsigned NUM_CPORTS = 2;
  localparam int unsigned NUM_IOPORTS = 1;
  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_SETS = 16;
  localparam int unsigned NUM_TRK = 4;

  // Cluster type of each caching port, bit set for MEI
  localparam logic [NUM_CPORTS-1:0] CPORT_IS_MEI = 2'b10;

  // MEI ports whose reset policy serves shared reads non-allocating
  localparam logic [NUM_CPORTS-1:0] CPORT_READ_NONALLOC = 2'b00;

endpackage
