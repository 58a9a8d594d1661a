// Build constants of the small build.
package ihn_cfg_pkg;

  localparam int unsigned NUM_CPORTS = 3;
  localparam int unsigned NUM_IOPORTS = 1;
  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_SETS = 512;
  localparam int unsigned NUM_TRK = 32;

  // Cluster type of each caching port, bit set for MEI
  localparam logic [NUM_CPORTS-1:0] CPORT_IS_MEI = 3'b110;

  // MEI ports whose reset policy serves shared reads non-allocating
  localparam logic [NUM_CPORTS-1:0] CPORT_READ_NONALLOC = 3'b100;

endpackage
