// Build constants of the large build.
package ihn_cfg_pkg;

  localparam int unsigned NUM_CPORTS = 6;
  localparam int unsigned NUM_IOPORTS = 2;
  localparam int unsigned NUM_SLICES = 4;
  localparam int unsigned NUM_SETS = 1024;
  localparam int unsigned NUM_TRK = 64;

  // Cluster type of each caching port, bit set for MEI
  localparam logic [NUM_CPORTS-1:0] CPORT_IS_MEI = 6'b111100;

  // MEI ports whose reset policy serves shared reads non-allocating
  localparam logic [NUM_CPORTS-1:0] CPORT_READ_NONALLOC = 6'b110000;

endpackage
