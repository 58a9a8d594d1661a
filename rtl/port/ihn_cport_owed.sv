// Owed give-backs of a caching port: counts per slice and class, and their offer.
module ihn_cport_owed
  import ihn_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input logic link_up,   // LINK_UP flop
    input logic link_stay, // LINK_UP flop set and the acknowledge high

    // Granted re-send dropped for want of a REQ credit
    input logic               drop,
    input logic [SLICE_W-1:0] drop_slice,
    input qos_t               drop_qos,

    // Offer to the crossbar, ahead of the buffer head
    output logic  offer_valid,
    output creq_t offer_req,
    input  logic  offer_ready
);

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    qos_t               qos;
  } owed_type_t;

  localparam int unsigned NUM_TYPES = NUM_SLICES * NUM_QOS;
  localparam int unsigned TYPE_W = $bits(owed_type_t);
  localparam int unsigned COUNT_W = $clog2(NUM_TRK + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = COUNT_W'(NUM_TRK);

  logic       [NUM_TYPES-1:0][COUNT_W-1:0] count_q;
  logic       [NUM_TYPES-1:0][COUNT_W-1:0] count;  // zero while the link is down
  logic       [NUM_TYPES-1:0][COUNT_W-1:0] count_d;
  logic       [NUM_TYPES-1:0]              count_en;
  logic       [NUM_TYPES-1:0]              inc;
  logic       [NUM_TYPES-1:0]              dec;
  logic       [NUM_TYPES-1:0]              rest;  // left nonzero by the offer's take
  logic       [NUM_TYPES-1:0]              above;  // types after the offer
  owed_type_t                              drop_type;
  logic                                    take;
  logic                                    offer_valid_q;
  logic                                    offer_valid_d;
  logic                                    offer_en;
  owed_type_t                              offer_type_q;
  owed_type_t                              offer_type_d;
  logic       [          1:0]              search_found;
  owed_type_t [          1:0]              search_type;
  logic                                    rest_found;
  owed_type_t                              rest_type;
  logic       [   TYPE_W-1:0]              drop_distance;
  logic       [   TYPE_W-1:0]              rest_distance;
  logic                                    drop_first;

  assign drop_type.slice = drop_slice;
  assign drop_type.qos   = drop_qos;
  assign take            = offer_valid_q && offer_ready;

  // COUNTS
  // A granted re-send dropped for want of a REQ credit never enters the
  // buffer, so its give-back is counted here and sent later. Counts are zero
  // from the cycle the LINK_UP flop falls, since the slice then returns every
  // reservation of the port, and a drop in the link's first cycle is not
  // counted, since the port holds no grant then. The flops clear while the
  // LINK_UP flop is low and are read through it, so that the acknowledge
  // input drives the offer register only and not every count bit.
  for (genvar index = 0; index < NUM_TYPES; index++) begin : g_count
    localparam owed_type_t TYPE = owed_type_t'(TYPE_W'(index));

    logic [COUNT_W-1:0] up;
    logic [COUNT_W-1:0] down;

    assign inc[index] = drop && (drop_type == TYPE);
    assign dec[index] = take && (offer_type_q == TYPE);

    assign count[index] = link_up ? count_q[index] : '0;

    // Both steps come from the flop, and the late events only select one
    assign up = (count[index] == COUNT_MAX) ? COUNT_MAX : count[index] + COUNT_W'(1);
    assign down = count[index] - COUNT_W'(1);

    always_comb begin
      if (!link_up) begin
        count_d[index] = '0;
      end else if (inc[index] && !dec[index]) begin
        count_d[index] = up;
      end else if (dec[index] && !inc[index]) begin
        count_d[index] = down;
      end else begin
        count_d[index] = count[index];
      end
    end

    assign count_en[index] = !link_up || inc[index] || dec[index];

    assign rest[index] = (count[index] != '0)
        && !((offer_type_q == TYPE) && (count[index] == COUNT_W'(1)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[index] <= '0;
      end else if (count_en[index]) begin
        count_q[index] <= count_d[index];
      end
    end
  end

  // ROUND ROBIN OVER THE TYPES
  // The counts that the offer's take leaves are searched from the flops alone,
  // the first search above the offer and the second over every type. Each runs
  // over the classes of every slice in parallel and then over the slices, so no
  // carry chain spans all the counts. This cycle's drop and the crossbar's
  // ready come late and only select.
  assign above = ~((NUM_TYPES'(2) << offer_type_q) - NUM_TYPES'(1));

  for (genvar search = 0; search < 2; search++) begin : g_search
    logic [ NUM_TYPES-1:0]              search_vec;
    logic [NUM_SLICES-1:0]              slice_found;
    qos_t [NUM_SLICES-1:0]              slice_class;
    logic [NUM_SLICES-1:0][NUM_QOS-1:0] unused_class_onehot;
    logic [NUM_SLICES-1:0]              unused_slice_onehot;

    assign search_vec = (search == 0) ? rest & above : rest;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      ihn_first_set #(
          .N(NUM_QOS)
      ) u_class_first (
          .vec   (search_vec[slice*NUM_QOS+:NUM_QOS]),
          .found (slice_found[slice]),
          .idx   (slice_class[slice]),
          .onehot(unused_class_onehot[slice])
      );
    end

    ihn_first_set #(
        .N(NUM_SLICES)
    ) u_slice_first (
        .vec   (slice_found),
        .found (search_found[search]),
        .idx   (search_type[search].slice),
        .onehot(unused_slice_onehot)
    );

    assign search_type[search].qos = slice_class[search_type[search].slice];
  end

  assign rest_found = search_found[1];
  assign rest_type = search_found[0] ? search_type[0] : search_type[1];

  // The drop goes first when it comes sooner after the offer in round robin.
  // The types are numbered to a power of two, so the distance wraps by itself.
  assign drop_distance = drop_type - offer_type_q - TYPE_W'(1);
  assign rest_distance = rest_type - offer_type_q - TYPE_W'(1);
  assign drop_first = !rest_found || (drop && (drop_distance < rest_distance));

  // OFFER REGISTER
  // The register is loaded from the counts' next state, so it never offers a
  // count that its own take has just emptied. With no offer every count is
  // zero, so only this cycle's drop can be next. An offer the crossbar does
  // not take stays as it is.
  always_comb begin
    if (!link_stay) begin
      offer_valid_d = 1'b0;
      offer_type_d  = offer_type_q;
    end else if (!offer_valid_q) begin
      offer_valid_d = drop;
      offer_type_d  = drop_type;
    end else if (!offer_ready) begin
      offer_valid_d = 1'b1;
      offer_type_d  = offer_type_q;
    end else begin
      offer_valid_d = rest_found || drop;
      offer_type_d  = drop_first ? drop_type : rest_type;
    end
  end

  assign offer_en = offer_valid_q || offer_valid_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
      offer_type_q  <= '0;
    end else if (offer_en) begin
      offer_valid_q <= offer_valid_d;
      offer_type_q  <= offer_type_d;
    end
  end

  // OFFERED REQUEST
  // The line address equal to the slice number hashes to that slice
  assign offer_valid         = offer_valid_q;
  assign offer_req.op        = OP_READ_SHARED;
  assign offer_req.addr      = {LINE_ADDR_W'(offer_type_q.slice), LINE_OFFSET_W'(0)};
  assign offer_req.src       = port_idx_t'(PORT_ID);
  assign offer_req.txn       = '0;
  assign offer_req.qos       = offer_type_q.qos;
  assign offer_req.granted   = 1'b1;
  assign offer_req.give_back = 1'b1;
  assign offer_req.size      = '0;
  assign offer_req.amo       = AMO_SWAP;

endmodule
