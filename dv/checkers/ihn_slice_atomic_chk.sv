// Assertion bound into the top level on the requests that reach the slices.
module ihn_slice_atomic_chk
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic  [NUM_SLICES-1:0][NUM_PORTS-1:0] xbar_slc_req_valid,
    input creq_t [NUM_SLICES-1:0][NUM_PORTS-1:0] xbar_slc_req
);

  // An atomic reaches a slice only from a caching port. The I/O bridges issue
  // none, so the tracker's hold of an atomic's COMP for a requester that sends
  // no COMP_ACK is never reached in the block. The slice bench drives such
  // atomics on purpose, so this holds at the top level only.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    for (genvar port = NUM_CPORTS; port < NUM_PORTS; port++) begin : g_io
      a_atomic_from_cport :
      assert property (@(posedge clk) disable iff (!rst_n)
          xbar_slc_req_valid[slice][port] |-> (xbar_slc_req[slice][port].op != OP_ATOMIC));
    end
  end

endmodule

bind ihn_top ihn_slice_atomic_chk u_slice_atomic_chk (.*);
