// Build constants of the arbiter proof: two ports, two trackers and two sets.
package ihn_cfg_pkg;

  localparam int unsigned NUM_CPORTS = 1;
  localparam int unsigned NUM_IOPORTS = 1;
  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_SETS = 2;
  localparam int unsigned NUM_TRK = 2;

  // Cluster type of each caching port, bit set for MEI
  localparam logic [NUM_CPORTS-1:0] CPORT_IS_MEI = 1'b0;

  // MEI ports whose reset policy serves shared reads non-allocating
  localparam logic [NUM_CPORTS-1:0] CPORT_READ_NONALLOC = 1'b0;

endpackage
