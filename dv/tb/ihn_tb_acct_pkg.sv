// Request wait and tracker lifetime accounting, filled by the accounting monitors.
package ihn_tb_acct_pkg;

  import ihn_pkg::*;

  // REQUEST WAIT PARTS
  // The five parts add up to the wait from the first send at the port to the allocation
  typedef enum int {
    WAIT_ADAPTER = 0,  // first send, port input to the crossbar handshake
    WAIT_XBAR    = 1,  // crossbar handshake to valid at the slice input
    WAIT_INPUT   = 2,  // valid at the slice input to acceptance (to allocation when not retried)
    WAIT_RETRY   = 3,  // acceptance of the retried send to the credit grant at the arbiter
    WAIT_GRANT   = 4   // credit grant to allocation
  } wait_part_e;
  localparam int unsigned NUM_WAIT_PARTS = 5;

  // Parts of the grant-to-allocation time
  typedef enum int {
    RESEND_TO_PORT = 0,  // grant at the arbiter to the CREDIT response at the port
    RESEND_CLUSTER = 1,  // CREDIT at the port to the re-send at the port
    RESEND_PATH    = 2,  // re-send through the adapter and the crossbar
    RESEND_INPUT   = 3   // re-send at the slice input to the allocation
  } resend_part_e;
  localparam int unsigned NUM_RESEND_PARTS = 4;

  // TRACKER LIFETIME PARTS
  // Every cycle from allocation to the tracker free goes to exactly one part
  typedef enum int {
    LIFE_PIPE   = 0,  // allocation or rerun to the flow start in s4
    LIFE_SLEEP  = 1,  // asleep behind a pending line, or a replay waiting on a locked set
    LIFE_MEMORY = 2,  // memory read or write outstanding
    LIFE_SNOOP  = 3,  // snoops outstanding
    LIFE_SEND   = 4,  // data and responses to the requester
    LIFE_ACK    = 5,  // waiting for the comp-ack
    LIFE_DATA   = 6,  // inbound data, before its first beat reaches the port
    LIFE_INPATH = 7,  // inbound data, from the port to the line buffer
    LIFE_OTHER  = 8   // nothing outstanding until the tracker frees
  } life_part_e;
  localparam int unsigned NUM_LIFE_PARTS = 9;

  // Inbound data at each adapter's crossbar output, over the measured window
  int unsigned dat_offered[NUM_CPORTS];
  int unsigned dat_held[NUM_CPORTS];
  int unsigned dat_port_beats[NUM_CPORTS];
  int unsigned dat_credits[NUM_CPORTS];

  // Last cycle in which a data beat for each slice and tracker arrived at a port
  longint dat_at_port[NUM_SLICES][NUM_TRK];

  // The monitors stay idle unless a test turns them on
  bit enabled = 1'b0;

  // REQUEST RECORDS
  typedef struct {
    bit     open;        // first send seen, allocation not yet
    bit     data_open;   // allocated, last data beat not yet at the port
    int     phase;       // 1 adapter, 2 crossbar, 3 slice input, 4 accepted
    int     held;        // first send at the adapter output with the crossbar not ready
    int     retries;
    int     slice;
    int     qos;
    bit     counted;     // allocated in the measured window
    longint port_in;
    longint xbar_in;
    longint slice_in;
    longint accepted;
    longint grant_arb;
    longint grant_port;
    longint resend_port;
    longint resend_slice;
    longint alloc;
  } request_t;

  request_t request[NUM_CPORTS][2**TXN_W];

  // Credit grants per slice, port and class, in the order they were issued
  longint grant_arb_queue[NUM_SLICES][NUM_CPORTS][NUM_QOS][$];
  longint grant_port_queue[NUM_SLICES][NUM_CPORTS][NUM_QOS][$];

  // Per class: count, part sums, worst request
  int unsigned     wait_count[NUM_QOS];
  int unsigned     wait_retried[NUM_QOS];
  longint unsigned wait_sum[NUM_QOS][NUM_WAIT_PARTS];
  longint unsigned resend_sum[NUM_QOS][NUM_RESEND_PARTS];
  longint unsigned held_sum[NUM_QOS];
  int unsigned     worst_held[NUM_QOS];
  int unsigned     worst_total[NUM_QOS];
  int unsigned     worst_part[NUM_QOS][NUM_WAIT_PARTS];
  int unsigned     worst_resend[NUM_QOS][NUM_RESEND_PARTS];
  int              worst_port[NUM_QOS];
  int              worst_slice[NUM_QOS];
  op_e             worst_op[NUM_QOS];
  longint          worst_sent[NUM_QOS];   // first send at the port
  longint          worst_alloc[NUM_QOS];  // tracker allocation
  int unsigned     anomaly_unmatched;  // allocation of a caching request with no send seen
  int unsigned     anomaly_no_grant;   // granted re-send with no grant seen for its type
  int unsigned     anomaly_double;     // request retried more than once

  // Port round trip, first send to the last data beat at the port, per port and slice
  int unsigned     trip_count[NUM_CPORTS][NUM_SLICES];
  longint unsigned trip_sum[NUM_CPORTS][NUM_SLICES];
  longint unsigned trip_wait_sum[NUM_CPORTS][NUM_SLICES];
  int unsigned     trip_max[NUM_CPORTS][NUM_SLICES];

  // Tracker lifetimes, per class of the allocated request
  int unsigned     life_count[NUM_QOS];
  longint unsigned life_sum[NUM_QOS][NUM_LIFE_PARTS];
  int unsigned     life_worst_total[NUM_QOS];
  int unsigned     life_worst_part[NUM_QOS][NUM_LIFE_PARTS];
  int              life_worst_slice[NUM_QOS];
  localparam int unsigned NUM_FLOWS = 16;
  int unsigned     flow_count[NUM_FLOWS];
  longint unsigned flow_sum[NUM_FLOWS][NUM_LIFE_PARTS];

  function automatic void clear_stats();
    for (int q = 0; q < NUM_QOS; q++) begin
      wait_count[q] = 0;
      wait_retried[q] = 0;
      worst_total[q] = 0;
      held_sum[q] = 0;
      worst_held[q] = 0;
      worst_port[q] = -1;
      worst_slice[q] = -1;
      worst_op[q] = OP_READ_SHARED;
      worst_sent[q] = -1;
      worst_alloc[q] = -1;
      life_count[q] = 0;
      life_worst_total[q] = 0;
      life_worst_slice[q] = -1;
      for (int k = 0; k < NUM_WAIT_PARTS; k++) begin
        wait_sum[q][k] = 0;
        worst_part[q][k] = 0;
      end
      for (int k = 0; k < NUM_RESEND_PARTS; k++) begin
        resend_sum[q][k] = 0;
        worst_resend[q][k] = 0;
      end
      for (int k = 0; k < NUM_LIFE_PARTS; k++) begin
        life_sum[q][k] = 0;
        life_worst_part[q][k] = 0;
      end
    end
    for (int f = 0; f < NUM_FLOWS; f++) begin
      flow_count[f] = 0;
      for (int k = 0; k < NUM_LIFE_PARTS; k++) flow_sum[f][k] = 0;
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        trip_count[p][s] = 0;
        trip_sum[p][s] = 0;
        trip_wait_sum[p][s] = 0;
        trip_max[p][s] = 0;
      end
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      dat_offered[p] = 0;
      dat_held[p] = 0;
      dat_port_beats[p] = 0;
      dat_credits[p] = 0;
    end
    anomaly_unmatched = 0;
    anomaly_no_grant = 0;
    anomaly_double = 0;
  endfunction

  // Home reset: every record and grant is dropped
  function automatic void clear_requests();
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int t = 0; t < 2 ** TXN_W; t++) begin
        request[p][t].open = 1'b0;
        request[p][t].data_open = 1'b0;
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int q = 0; q < NUM_QOS; q++) begin
          grant_arb_queue[s][p][q].delete();
          grant_port_queue[s][p][q].delete();
        end
      end
    end
  endfunction

  function automatic longint later(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // An allocation closes the request's wait
  function automatic void close_wait(int port, int txn, op_e op, longint now, bit measure);
    int unsigned part[NUM_WAIT_PARTS];
    int unsigned resend[NUM_RESEND_PARTS];
    int unsigned total;
    request_t r;
    r = request[port][txn];
    if (!r.open) begin
      anomaly_unmatched++;
      return;
    end
    request[port][txn].open = 1'b0;
    request[port][txn].alloc = now;
    request[port][txn].data_open = 1'b1;
    request[port][txn].counted = measure;
    if (!measure) return;
    part = '{default: 0};
    resend = '{default: 0};
    part[WAIT_ADAPTER] = int'(r.xbar_in - r.port_in);
    part[WAIT_XBAR] = int'(r.slice_in - r.xbar_in);
    if (r.retries == 0) begin
      part[WAIT_INPUT] = int'(now - r.slice_in);
    end else begin
      part[WAIT_INPUT] = int'(r.accepted - r.slice_in);
      part[WAIT_RETRY] = int'(later(r.grant_arb, r.accepted) - r.accepted);
      part[WAIT_GRANT] = int'(now - later(r.grant_arb, r.accepted));
      resend[RESEND_TO_PORT] = int'(later(r.grant_port, r.grant_arb) - r.grant_arb);
      resend[RESEND_CLUSTER] = int'(later(r.resend_port, r.grant_port) - r.grant_port);
      resend[RESEND_PATH] = int'(r.resend_slice - r.resend_port);
      resend[RESEND_INPUT] = int'(now - r.resend_slice);
    end
    total = int'(now - r.port_in);
    wait_count[r.qos]++;
    if (r.retries != 0) wait_retried[r.qos]++;
    for (int k = 0; k < NUM_WAIT_PARTS; k++) wait_sum[r.qos][k] += part[k];
    for (int k = 0; k < NUM_RESEND_PARTS; k++) resend_sum[r.qos][k] += resend[k];
    held_sum[r.qos] += r.held;
    if (total > worst_total[r.qos] || worst_port[r.qos] < 0) begin
      worst_total[r.qos] = total;
      worst_held[r.qos] = r.held;
      worst_part[r.qos] = part;
      worst_resend[r.qos] = resend;
      worst_port[r.qos] = port;
      worst_slice[r.qos] = r.slice;
      worst_op[r.qos] = op;
      worst_sent[r.qos] = r.port_in;
      worst_alloc[r.qos] = now;
    end
  endfunction

  // The last data beat at the port closes the round trip
  function automatic void close_trip(int port, int txn, longint now);
    request_t r;
    int unsigned trip;
    r = request[port][txn];
    if (!r.data_open) return;
    request[port][txn].data_open = 1'b0;
    if (!r.counted) return;
    trip = int'(now - r.port_in);
    trip_count[port][r.slice]++;
    trip_sum[port][r.slice] += trip;
    trip_wait_sum[port][r.slice] += r.alloc - r.port_in;
    if (trip > trip_max[port][r.slice]) trip_max[port][r.slice] = trip;
  endfunction

  function automatic void close_life(int qos, int slice, int flow, int unsigned part[NUM_LIFE_PARTS]);
    int unsigned total;
    total = 0;
    if (flow >= 0 && flow < NUM_FLOWS) begin
      flow_count[flow]++;
      for (int k = 0; k < NUM_LIFE_PARTS; k++) flow_sum[flow][k] += part[k];
    end
    for (int k = 0; k < NUM_LIFE_PARTS; k++) total += part[k];
    life_count[qos]++;
    for (int k = 0; k < NUM_LIFE_PARTS; k++) life_sum[qos][k] += part[k];
    if (total >= life_worst_total[qos]) begin
      life_worst_total[qos] = total;
      life_worst_part[qos] = part;
      life_worst_slice[qos] = slice;
    end
  endfunction

  // REPORTS
  function automatic string mean_text(longint unsigned sum, int unsigned count);
    if (count == 0) return "-";
    return $sformatf("%0.1f", real'(sum) / real'(count));
  endfunction

  function automatic void report_wait(string test);
    $display("%s: request wait, first send at the port to tracker allocation (cycles)", test);
    $display("%s:   class  row    requests retried  adapter (held)  crossbar  input  retry-grant  grant-alloc  total | grant-alloc: to-port cluster path input",
             test);
    for (int q = 0; q < NUM_QOS; q++) begin
      longint unsigned total_sum;
      total_sum = 0;
      for (int k = 0; k < NUM_WAIT_PARTS; k++) total_sum += wait_sum[q][k];
      $display("%s:   %0d      mean   %0d %0d  %s (%s)  %s  %s  %s  %s  %s | %s %s %s %s", test, q, wait_count[q],
               wait_retried[q], mean_text(wait_sum[q][WAIT_ADAPTER], wait_count[q]),
               mean_text(held_sum[q], wait_count[q]),
               mean_text(wait_sum[q][WAIT_XBAR], wait_count[q]),
               mean_text(wait_sum[q][WAIT_INPUT], wait_count[q]),
               mean_text(wait_sum[q][WAIT_RETRY], wait_count[q]),
               mean_text(wait_sum[q][WAIT_GRANT], wait_count[q]), mean_text(total_sum, wait_count[q]),
               mean_text(resend_sum[q][RESEND_TO_PORT], wait_retried[q]),
               mean_text(resend_sum[q][RESEND_CLUSTER], wait_retried[q]),
               mean_text(resend_sum[q][RESEND_PATH], wait_retried[q]),
               mean_text(resend_sum[q][RESEND_INPUT], wait_retried[q]));
      $display("%s:   %0d      worst  port %0d slice %0d  %0d (%0d)  %0d  %0d  %0d  %0d  %0d | %0d %0d %0d %0d | %s sent %0d allocated %0d",
               test, q, worst_port[q], worst_slice[q], worst_part[q][WAIT_ADAPTER], worst_held[q],
               worst_part[q][WAIT_XBAR], worst_part[q][WAIT_INPUT], worst_part[q][WAIT_RETRY],
               worst_part[q][WAIT_GRANT], worst_total[q], worst_resend[q][RESEND_TO_PORT],
               worst_resend[q][RESEND_CLUSTER], worst_resend[q][RESEND_PATH], worst_resend[q][RESEND_INPUT],
               worst_op[q].name(), worst_sent[q], worst_alloc[q]);
    end
    $display("%s:   held: adapter cycles with the request at its output and the crossbar not ready", test);
    $display("%s:   sent and allocated: cycles of the worst request's first send at the port and of its allocation",
             test);
    $display("%s:   retry-grant and grant-alloc means are over all requests, the grant-alloc parts over retried requests",
             test);
    $display("%s:   accounting: %0d allocations with no send seen, %0d re-sends with no grant seen, %0d requests retried twice",
             test, anomaly_unmatched, anomaly_no_grant, anomaly_double);
  endfunction

  function automatic void report_life(string test);
    $display("%s: tracker lifetime, allocation to tracker free (cycles)", test);
    $display("%s:   class  row    trackers  pipeline  sleep  memory  snoops  send  comp-ack  data-at-port data-to-slice  other  total",
             test);
    for (int q = 0; q < NUM_QOS; q++) begin
      longint unsigned total_sum;
      int unsigned worst_sum;
      total_sum = 0;
      for (int k = 0; k < NUM_LIFE_PARTS; k++) total_sum += life_sum[q][k];
      $display("%s:   %0d      mean   %0d  %s  %s  %s  %s  %s  %s  %s  %s  %s  %s", test, q, life_count[q],
               mean_text(life_sum[q][LIFE_PIPE], life_count[q]),
               mean_text(life_sum[q][LIFE_SLEEP], life_count[q]),
               mean_text(life_sum[q][LIFE_MEMORY], life_count[q]),
               mean_text(life_sum[q][LIFE_SNOOP], life_count[q]),
               mean_text(life_sum[q][LIFE_SEND], life_count[q]),
               mean_text(life_sum[q][LIFE_ACK], life_count[q]),
               mean_text(life_sum[q][LIFE_DATA], life_count[q]),
               mean_text(life_sum[q][LIFE_INPATH], life_count[q]),
               mean_text(life_sum[q][LIFE_OTHER], life_count[q]), mean_text(total_sum, life_count[q]));
      worst_sum = life_worst_total[q];
      $display("%s:   %0d      worst  slice %0d  %0d  %0d  %0d  %0d  %0d  %0d  %0d  %0d  %0d  %0d", test, q,
               life_worst_slice[q], life_worst_part[q][LIFE_PIPE], life_worst_part[q][LIFE_SLEEP],
               life_worst_part[q][LIFE_MEMORY], life_worst_part[q][LIFE_SNOOP],
               life_worst_part[q][LIFE_SEND], life_worst_part[q][LIFE_ACK],
               life_worst_part[q][LIFE_DATA], life_worst_part[q][LIFE_INPATH], life_worst_part[q][LIFE_OTHER],
               worst_sum);
    end
    for (int f = 0; f < NUM_FLOWS; f++) begin
      longint unsigned total_sum;
      if (flow_count[f] == 0) continue;
      total_sum = 0;
      for (int k = 0; k < NUM_LIFE_PARTS; k++) total_sum += flow_sum[f][k];
      $display("%s:   flow %0d mean   %0d  %s  %s  %s  %s  %s  %s  %s  %s  %s  %s", test, f, flow_count[f],
               mean_text(flow_sum[f][LIFE_PIPE], flow_count[f]), mean_text(flow_sum[f][LIFE_SLEEP], flow_count[f]),
               mean_text(flow_sum[f][LIFE_MEMORY], flow_count[f]), mean_text(flow_sum[f][LIFE_SNOOP], flow_count[f]),
               mean_text(flow_sum[f][LIFE_SEND], flow_count[f]), mean_text(flow_sum[f][LIFE_ACK], flow_count[f]),
               mean_text(flow_sum[f][LIFE_DATA], flow_count[f]), mean_text(flow_sum[f][LIFE_INPATH], flow_count[f]),
               mean_text(flow_sum[f][LIFE_OTHER], flow_count[f]),
               mean_text(total_sum, flow_count[f]));
    end
    $display("%s:   flows are the flow codes of the tracker's last start in s4", test);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (dat_port_beats[p] == 0 && dat_offered[p] == 0) continue;
      $display("%s:   inbound data port %0d: %0d beats at the port, %0d DAT credits returned, %0d cycles offered to the crossbar, %0d of them held",
               test, p, dat_port_beats[p], dat_credits[p], dat_offered[p], dat_held[p]);
    end
  endfunction

  function automatic void report_trip(string test, int unsigned ports, int unsigned limit);
    $display("%s: port round trip, first send to the last data beat at the port (cycles, limit %0d)", test,
             limit);
    for (int p = 0; p < ports; p++) begin
      longint unsigned port_sum;
      int unsigned port_count;
      port_sum = 0;
      port_count = 0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        $display("%s:   port %0d slice %0d: %0d reads, mean %s (wait for a tracker %s), max %0d", test, p, s,
                 trip_count[p][s], mean_text(trip_sum[p][s], trip_count[p][s]),
                 mean_text(trip_wait_sum[p][s], trip_count[p][s]), trip_max[p][s]);
        port_sum += trip_sum[p][s];
        port_count += trip_count[p][s];
      end
      $display("%s:   port %0d: %0d reads, mean %s", test, p, port_count, mean_text(port_sum, port_count));
    end
  endfunction

endpackage
