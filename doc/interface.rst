Isonoe-HN interface specification
=================================

Isonoe-HN is a sliced home node with an inclusive snoop filter. Caching
clusters connect to caching ports that carry the protocol defined here,
non-caching masters connect to AXI4 slave ports, each slice reads and writes
memory through its own AXI4 master port, and software reaches the block over
APB. Everything in this note holds for both builds unless a table gives two
values.

=====================================  ===========  ===========
build constant                         large build  small build
=====================================  ===========  ===========
caching ports (``NUM_CPORTS``)         6 (0 to 5)   3 (0 to 2)
I/O ports (``NUM_IOPORTS``)            2 (6, 7)     1 (3)
slices and memory ports                4            2
filter sets per slice                  1,024        512
filter ways per set                    16           16
trackers per slice                     64           32
transactions in flight                 256          64
=====================================  ===========  ===========

Addresses and lines
-------------------

Addresses are 40-bit byte addresses and lines are 64 bytes. The line address
is ``addr[39:6]``. Every data path is 256 bits wide, so a line is two beats.
Beat 0 holds bytes 0 to 31 of the line and beat 1 bytes 32 to 63, and within a
beat byte ``i`` sits in bits ``8i+7:8i``.

A line belongs to one slice, chosen by a hash of its address. With
``line = addr[39:6]``, ``SLICE_W`` of 2 (large) or 1 (small) and ``SET_W`` of
10 (large) or 9 (small):

* slice = ``line[SLICE_W-1:0] ^ line[SLICE_W+SET_W +: SLICE_W]``
* set = ``line[SLICE_W +: SET_W]``
* tag = ``line[33:SLICE_W+SET_W]``, 22 bits (large) or 24 bits (small)

The line is rebuilt from its slice, set and tag as
``{tag, set, slice ^ tag[SLICE_W-1:0]}``. Two lines in one slice and one set
compete for the 16 ways of that set.

Top-level ports
---------------

The top module is ``ihn_top``. Both builds have the same signals. Payloads are
packed structs of ``ihn_pkg``, with the first field in the most significant
bits. An array of ``N`` payloads is indexed by port or slice, port ``p`` in
element ``p``. The widths of the message structs are in the protocol sections.

Clock, reset, APB and interrupt:

==================  =====  =====  =============================================
signal              dir    width  meaning
==================  =====  =====  =============================================
``clk``             in     1      the only clock
``rst_n``           in     1      asynchronous active-low reset
``apb_hn_psel``     in     1      APB select
``apb_hn_penable``  in     1      APB enable
``apb_hn_pwrite``   in     1      APB write
``apb_hn_paddr``    in     16     APB byte address
``apb_hn_pwdata``   in     32     APB write data
``apb_hn_pstrb``    in     4      APB write strobes, must be all ones
``apb_hn_pprot``    in     3      APB protection, ignored
``hn_apb_pready``   out    1      APB ready
``hn_apb_prdata``   out    32     APB read data
``hn_apb_pslverr``  out    1      APB error
``hn_irq``          out    1      interrupt, high level
==================  =====  =====  =============================================

Caching ports. Widths are given as large / small. ``cport_vec_t`` has one bit
per caching port.

========================  ===  =========================  ============================
signal                    dir  type, large / small bits   meaning
========================  ===  =========================  ============================
``hn_cl_link_req``        out  ``cport_vec_t``, 6 / 3     link request
``cl_hn_link_ack``        in   ``cport_vec_t``, 6 / 3     link acknowledge
``cl_hn_coh_req``         in   ``cport_vec_t``, 6 / 3     coherence request
``hn_cl_coh_ack``         out  ``cport_vec_t``, 6 / 3     coherence acknowledge
``cl_hn_req_valid``       in   ``cport_vec_t``, 6 / 3     inbound REQ valid
``cl_hn_req``             in   6 / 3 x ``native_req_t``   inbound REQ payload
``hn_cl_req_credit``      out  ``cport_vec_t``, 6 / 3     REQ credit return
``cl_hn_rsp_valid``       in   ``cport_vec_t``, 6 / 3     inbound RSP valid
``cl_hn_rsp``             in   6 / 3 x ``rsp_in_t``       inbound RSP payload
``hn_cl_rsp_credit``      out  ``cport_vec_t``, 6 / 3     inbound RSP credit return
``cl_hn_dat_valid``       in   ``cport_vec_t``, 6 / 3     inbound DAT valid
``cl_hn_dat``             in   6 / 3 x ``dat_in_t``       inbound DAT payload
``hn_cl_dat_credit``      out  ``cport_vec_t``, 6 / 3     inbound DAT credit return
``hn_cl_snp_valid``       out  ``cport_vec_t``, 6 / 3     SNP valid
``hn_cl_snp``             out  6 / 3 x                    SNP payload
                               ``native_snp_msg_t``
``cl_hn_snp_credit``      in   ``cport_vec_t``, 6 / 3     SNP credit return
``hn_cl_rsp_valid``       out  ``cport_vec_t``, 6 / 3     outbound RSP valid
``hn_cl_rsp``             out  6 / 3 x                    outbound RSP payload
                               ``native_rsp_msg_t``
``cl_hn_rsp_credit``      in   ``cport_vec_t``, 6 / 3     outbound RSP credit return
``hn_cl_dat_valid``       out  ``cport_vec_t``, 6 / 3     outbound DAT valid
``hn_cl_dat``             out  6 / 3 x                    outbound DAT payload
                               ``native_dat_msg_t``
``cl_hn_dat_credit``      in   ``cport_vec_t``, 6 / 3     outbound DAT credit return
========================  ===  =========================  ============================

I/O ports, one element per I/O port (2 in the large build, 1 in the small
build). ``io_ax_t`` is 73 bits, ``io_w_t`` 289, ``io_b_t`` 10 and ``io_r_t``
267.

===================  ===  ===========  ======================================
signal               dir  type         meaning
===================  ===  ===========  ======================================
``io_hn_aw_valid``   in   1 per port   AWVALID
``io_hn_aw``         in   ``io_ax_t``  AWID, AWADDR, AWLEN, AWSIZE, AWBURST,
                                       AWLOCK, AWCACHE, AWPROT, AWQOS
``hn_io_aw_ready``   out  1 per port   AWREADY
``io_hn_w_valid``    in   1 per port   WVALID
``io_hn_w``          in   ``io_w_t``   WDATA, WSTRB, WLAST
``hn_io_w_ready``    out  1 per port   WREADY
``hn_io_b_valid``    out  1 per port   BVALID
``hn_io_b``          out  ``io_b_t``   BID, BRESP
``io_hn_b_ready``    in   1 per port   BREADY
``io_hn_ar_valid``   in   1 per port   ARVALID
``io_hn_ar``         in   ``io_ax_t``  ARID and the other AR fields as AW
``hn_io_ar_ready``   out  1 per port   ARREADY
``hn_io_r_valid``    out  1 per port   RVALID
``hn_io_r``          out  ``io_r_t``   RID, RDATA, RRESP, RLAST
``io_hn_r_ready``    in   1 per port   RREADY
===================  ===  ===========  ======================================

Field positions, from bit 0 up: ``io_ax_t`` is QOS 3:0, PROT 6:4, CACHE 10:7,
LOCK 11, BURST 13:12, SIZE 16:14, LEN 24:17, ADDR 64:25, ID 72:65.
``io_w_t`` is LAST 0, STRB 32:1, DATA 288:33. ``io_b_t`` is RESP 1:0,
ID 9:2. ``io_r_t`` is LAST 0, RESP 2:1, DATA 258:3, ID 266:259.

Memory ports, one element per slice (4 in the large build, 2 in the small
build). ``mem_ax_t`` is 59 bits, ``mem_w_t`` 289, ``mem_b_t`` 8 and
``mem_r_t`` 265.

====================  ===  ============  ====================================
signal                dir  type          meaning
====================  ===  ============  ====================================
``hn_mem_aw_valid``   out  1 per slice   AWVALID
``hn_mem_aw``         out  ``mem_ax_t``  AWID, AWADDR, AWLEN, AWSIZE, AWBURST
``mem_hn_aw_ready``   in   1 per slice   AWREADY
``hn_mem_w_valid``    out  1 per slice   WVALID
``hn_mem_w``          out  ``mem_w_t``   WDATA, WSTRB, WLAST
``mem_hn_w_ready``    in   1 per slice   WREADY
``mem_hn_b_valid``    in   1 per slice   BVALID
``mem_hn_b``          in   ``mem_b_t``   BID, BRESP
``hn_mem_b_ready``    out  1 per slice   BREADY
``hn_mem_ar_valid``   out  1 per slice   ARVALID
``hn_mem_ar``         out  ``mem_ax_t``  ARID, ARADDR, ARLEN, ARSIZE, ARBURST
``mem_hn_ar_ready``   in   1 per slice   ARREADY
``mem_hn_r_valid``    in   1 per slice   RVALID
``mem_hn_r``          in   ``mem_r_t``   RID, RDATA, RRESP, RLAST
``hn_mem_r_ready``    out  1 per slice   RREADY
====================  ===  ============  ====================================

Field positions, from bit 0 up: ``mem_ax_t`` is BURST 1:0, SIZE 4:2, LEN 12:5,
ADDR 52:13, ID 58:53. ``mem_w_t`` is as ``io_w_t``. ``mem_b_t`` is RESP 1:0,
ID 7:2. ``mem_r_t`` is LAST 0, RESP 2:1, DATA 258:3, ID 264:259.

Port timing
-----------

The partner of every port is taken to launch from and capture into its own
flops. We give each partner 30 % of the period (522 ps) on its
side of a port, and require the data to hold for at least 2 % of the period
(35 ps) after the clock edge at the partner's flops. Both figures count from
the partner's clock at its flops, which is taken to arrive 150 ps after the
clock edge at ``clk``, the insertion delay that we expect of both clock trees.
Layout constrains the ports that way (``syn/ihn_top_layout.sdc``, used by
``make pnr``). Synthesis times them against the ideal clock
(``syn/ihn_top.sdc``), where the insertion delay does not arise.

The AXI master ports of the slices (``hn_mem_*`` and ``mem_hn_*``) are
registered at the block's edge on every channel. ``hn_mem_*_valid`` never
depends on a ready input, and each input ends at a flop.

Reset and start-up
------------------

The block has one clock and one reset. ``rst_n`` is asserted asynchronously
and its release is synchronized, so the logic leaves reset on the second rising
edge of ``clk`` after ``rst_n`` rises. A reset drops every transaction, every
credit and the whole snoop filter.

After reset each slice writes every filter set invalid, one set per cycle, which
takes 1,024 cycles in the large build and 512 in the small build.
``STATUS.INIT_DONE`` is set when every slice has finished. No port accepts a
transfer while the logic behind it is in reset or init:

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - port
     - during reset
     - after reset, until init is done
   * - caching port
     - ``hn_cl_link_req``, every valid and every credit return low, inputs
       ignored
     - same, so the link cannot come up and no credit is granted
   * - I/O port
     - ``hn_io_aw_ready``, ``hn_io_w_ready``, ``hn_io_ar_ready``,
       ``hn_io_b_valid`` and ``hn_io_r_valid`` low
     - same
   * - memory port
     - every valid and ``hn_mem_b_ready``, ``hn_mem_r_ready`` low
     - no request is issued. ``hn_mem_b_ready`` and ``hn_mem_r_ready`` are high
       from the first cycle after reset
   * - APB
     - ``hn_apb_pready`` low
     - served, except the debug read and the lost-flag clear, which are refused
   * - coherence handshake
     - ``hn_cl_coh_ack`` low
     - no link is up, so no entry can start

What a reset of one side alone does:

* **Reset of the home.** Every link goes down, because ``hn_cl_link_req`` falls
  with ``rst_n``. Each cluster must then discard its credits and outstanding
  transactions, invalidate its cache and leave coherence (see the link
  handshake). The memory controller and the I/O masters share the home's reset,
  because AXI4 has no way to abandon a transfer. A memory response or I/O
  transfer from before the reset can therefore never reach the home after it.
* **Reset or power-off of one cluster.** The cluster drops
  ``cl_hn_link_ack``. The home takes that port's link down and brings it up
  again as described under the link handshake. The other ports are not
  affected. A cluster may do this only while it is outside the coherence
  domain with nothing outstanding. Otherwise it is a protocol error with the
  outcome given there.
* **Reset of the memory controller or an I/O master alone** is not supported.
  The integrator resets them with the home.

Caching-port protocol
---------------------

Links and credits
~~~~~~~~~~~~~~~~~

Each caching port has six channels. Inbound (cluster to home) are REQ, RSP and
DAT. Outbound (home to cluster) are SNP, RSP and DAT. Each channel is a
``valid`` bit with a payload, from the sender, and a credit-return bit from the
receiver. A sender may assert ``valid`` in a cycle only if it holds a credit
for that channel, and the message uses that credit. The receiver takes every
valid message and returns each credit by a one-cycle pulse when the buffer
space is free again. Each pulse is one credit, and at most one is returned per
cycle.

Credits count only while the link is up. When the link comes up both sides
start every counter at zero, and each receiver then grants its buffer depth one
credit per cycle. A receiver grants at most 31 credits on one channel. The home
grants these depths:

=======  ==========================
channel  credits granted by the home
=======  ==========================
REQ      8 messages
RSP      8 messages
DAT      8 beats
=======  ==========================

The cluster chooses its own depths for SNP, RSP and DAT, at least one each. A
message on a channel that holds no credit is a protocol error (CREDIT), and the
home drops it.

Link handshake
~~~~~~~~~~~~~~

Each caching port has a link request ``hn_cl_link_req`` from the home and a
link acknowledge ``cl_hn_link_ack`` from the cluster. The link is up while both
are high after the sequence below.

#. The home holds ``hn_cl_link_req`` low during reset and init, and after that
   until it has sampled ``cl_hn_link_ack`` low at least once. An acknowledge
   that is still high from an earlier session is never taken as the answer to
   a new request.
#. The home raises ``hn_cl_link_req``.
#. The cluster, once its cache is invalid and its counters are clear, raises
   ``cl_hn_link_ack``. The link is up from the cycle in which the home samples
   both high. In that cycle, and only from then on, each side may send credit
   pulses, and the other side counts them.
#. If ``cl_hn_link_ack`` falls while the link is up, the home lowers
   ``hn_cl_link_req`` in the next cycle, clears its credit counters in both
   directions, drops any message of the port still in its buffers, cancels
   every credit grant held for the port and forgets the port's retried
   requests. Its request stays low for at least one cycle, and then until the
   port is no longer busy in any slice and, when the loss took the port out
   of the domain, until the exit sweep that the loss started has passed every
   set. Then the sequence starts again at step 1.

A slice counts a caching port as busy while any of these holds:

* a tracker of one of the port's own requests has not yet sent the port its
  last response or data, or still expects its write data, or the slice still
  expects the port's COMP_ACK for one of them. This
  holds from allocation, so a request that sleeps in a wait chain or waits to
  replay counts as well.
* a tracker expects a snoop answer or snoop data from the port.
* a snoop, response or data beat for the port is still in the slice's
  outbound queues.

While the link is down the port's outbound messages are taken and dropped at
the port, and the request does not rise while one is still on its way from
the slices. Every snoop, response and data beat of a lost session has
therefore left the home before the link can come up again, and none of them
can reach the port in its next session, where a new request may reuse a
``txn``.

A cluster that sees ``hn_cl_link_req`` low discards its credits and every
outstanding transaction, invalidates its cache, leaves coherence and then
drops ``cl_hn_link_ack``. It may take as long as it needs. The home waits for
the acknowledge to fall however long that is.

The home lowers ``hn_cl_link_req`` only in reset and after the acknowledge has
fallen. The home samples a fallen acknowledge at the end of its first low
cycle, so a message or credit pulse that the home sends in that cycle still
belongs to the link, and the cluster discards it. The cluster may drop its
acknowledge on its own only while it is
outside the coherence domain with no request outstanding and no snoop
unanswered. If it drops it in the domain, while any slice counts the port
busy, or while a request of the port is still in the home without a tracker
(in the port adapter or crossbar, retried and not yet re-sent, or with its
answer on the way to the port), the home records one protocol error (LINK).
A request that is on its way to a tracker when the link falls counts as well,
because the slice counts the port busy before the link can come up again.
A re-send that the home has answered without a slice is no longer
outstanding, even while the return of its credit grant is still on its way
to the slice.
Requests without a tracker are dropped with the link and never answered. The
home finishes every tracker that waits on the
port as if the port had answered: a snoop counts as answered without data, a
comp-ack as received and write data that has not all arrived as cancelled.
Write data whose beats were all sent before the acknowledge fell may still
be taken whole, and its write then goes on as if the link had held, with
COMP after the write's response. It is never written in part. Snoop data
that the port
still owes after an answer with data is given up as well, and a read or an
atomic that waited for it reads memory instead. A write-back whose data is
cancelled completes without a memory write. A write unique or an atomic
whose data is cancelled writes none of its own bytes, but dirty data that a
snoop already brought into the home is still written to memory. That write
holds the snooped line alone, even when one beat of the write data had
arrived and been merged before the loss. Responses and
data for the port's own requests are dropped. The port leaves the domain as on an exit,
and entries that still name it are handled as exit errors. Dirty lines the
cluster held are lost.

Messages
~~~~~~~~

Fields are listed from the most significant bit down, with their bit ranges.
``htag`` is a home tag, {slice[1:0], tracker[5:0]}, which the home hands out
and the cluster returns unchanged. In the small build the slice is 0 or 1 and
the tracker 0 to 31.

Inbound REQ, ``native_req_t``, 62 bits:

=========  =====  ================================================================
field      bits   meaning
=========  =====  ================================================================
opcode     61:58  native request opcode, mapped through the port's request map
addr       57:18  byte address. Only atomics use bits 5:0
txn        17:10  transaction ID, unique among the port's outstanding requests
qos        9:8    QoS class, 3 is highest
granted    7      the request uses a credit grant (a re-send after RETRY)
size       6:4    log2 of the operand bytes, 2 or 3, atomics only
amo        3:0    atomic operation, atomics only
=========  =====  ================================================================

``size`` and ``amo`` are ignored for every request other than an atomic.

Inbound RSP, ``rsp_in_t``, 14 bits:

=========  =====  ================================================================
field      bits   meaning
=========  =====  ================================================================
kind       13:12  0 SNP_RESP, 1 COMP_ACK, other values are a protocol error (OPCODE)
htag       11:4   home tag of the snoop, or of the grant being acknowledged
had_line   3      the port held the line when the snoop arrived
data       2      two data beats follow on DAT
dirty      1      those beats are dirty
keep       0      the port still holds the line (S or clean unique) after the snoop
=========  =====  ================================================================

COMP_ACK carries ``htag`` only. Its flags are zero.

Inbound DAT, ``dat_in_t``, 300 bits:

=========  =======  ==============================================================
field      bits     meaning
=========  =======  ==============================================================
kind       299      0 SNOOP_DATA, 1 WRITE_DATA
htag       298:291  home tag of the snoop or of the GO
beat       290      beat index
dirty      289      the data is dirty
cancel     288      write-back cancelled by a snoop, WRITE_DATA only
byte_en    287:256  byte enables of the beat, ignored on SNOOP_DATA
data       255:0    data
=========  =======  ==============================================================

Outbound SNP, ``native_snp_msg_t``, 50 bits:

=========  =====  ================================================================
field      bits   meaning
=========  =====  ================================================================
opcode     49:48  native snoop, from the port's snoop map
addr       47:8   line address with bits 5:0 zero
htag       7:0    home tag to return in the response and snoop data
=========  =====  ================================================================

Outbound RSP, ``native_rsp_msg_t``, 25 bits:

=========  =====  ================================================================
field      bits   meaning
=========  =====  ================================================================
kind       24:22  0 GRANT, 1 GO, 2 COMP, 3 RETRY, 4 CREDIT, 5 ERR
txn        21:14  transaction ID of the request (zero for CREDIT)
state      13:12  native grant state (GRANT only)
htag       11:4   home tag to return (GRANT and GO)
slice      3:2    credit type, slice (RETRY and CREDIT)
qos        1:0    credit type, class (RETRY and CREDIT)
=========  =====  ================================================================

Fields that a kind does not use are zero.

Outbound DAT, ``native_dat_msg_t``, 276 bits:

=========  =======  ==============================================================
field      bits     meaning
=========  =======  ==============================================================
txn        275:268  transaction ID of the request
htag       267:260  home tag to return in COMP_ACK
beat       259      beat index
state      258:257  native grant state, the same on both beats
err        256      memory returned an error for this data
data       255:0    data
=========  =======  ==============================================================

Every line transfer is two beats, beat 0 and beat 1, on either direction. The
beats of one transfer may come in either order and may be interleaved with
beats of other transfers, because each beat names its transfer and index. A
SNP_RESP and its snoop data travel on different channels and may arrive in
either order. Messages on one channel from one slice to one port stay in
order. The home relies on no other order between channels, and neither may a
cluster.

Canonical states, requests and snoops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The snoop filter keeps for every tracked line a canonical state and a presence
vector with one bit per caching port.

=====  ====  ===================================================================
state  code  meaning
=====  ====  ===================================================================
I      0     not cached
S      1     clean in every present port
UC     2     unique in the present port, clean when granted
UD     3     unique in the present port, possibly dirty
=====  ====  ===================================================================

A MESI cluster moves from E to M silently, so the home snoops UC exactly like
UD. In UC and UD the one present port is the owner.

========================  ====  =========================================
canonical request         code  kind
========================  ====  =========================================
READ_SHARED               0     caching read
READ_UNIQUE               1     caching read for ownership
READ_ONCE                 2     non-caching read
CLEAN_UNIQUE              3     upgrade from S
WRITE_BACK                4     dirty eviction with data
EVICT                     5     clean eviction
WRITE_FULL                6     non-caching write of a whole line
WRITE_PARTIAL             7     non-caching write with byte enables
ATOMIC                    8     far atomic
CLEAN_SHARED              9     maintenance
CLEAN_INVALID             10    maintenance
MAKE_INVALID              11    maintenance
========================  ====  =========================================

READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK and EVICT are caching
requests. The others are non-caching and never make the requester a holder.

============  ====  =====================================================
snoop         code  what the snooped port does
============  ====  =====================================================
SNP_SHARED    0     keep the line in S if it can hold S, else go to I.
                    A unique holder returns the data
SNP_CLEAN     1     keep the line, clean. A unique holder returns the data
SNP_UNIQUE    2     go to I. A unique holder returns the data
SNP_INVALID   3     go to I without data. Dirty data is discarded
============  ====  =====================================================

A holder in S answers every snoop without data.

Grant states. A read is answered with a grant state. The adapter maps it to the
native state through the grant map. Grant I means the data may be used once
and not cached (READ_ONCE, a non-allocating read, an atomic result). Granted
data is always clean: dirty data that a snoop returned has been written to
memory, so a requester granted UC holds a clean unique line.

Translation table and native opcode spaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each caching port has a table in the registers (``POLICY``, ``GRANT_MAP``,
``SNOOP_MAP``, ``REQ_MAP0`` to ``REQ_MAP3``):

* the request map, 16 entries, from native opcode to a valid bit and a
  canonical request,
* the grant map, 4 entries, from canonical state to a holdable bit and a
  native state,
* the snoop map, 4 entries, from canonical snoop to native snoop,
* four policy bits:

  - ``can_hold_s``, the port can hold S,
  - ``read_nonalloc``, a READ_SHARED that cannot be granted S is served
    without allocation (grant I) rather than as a unique grant with
    invalidations,
  - ``silent_evict``, the port drops clean lines without EVICT,
  - ``unshared_uc``, a READ_SHARED that finds no other holder is granted UC.

The adapter applies the three maps. The decisions use the policy bits only.
Software must keep ``GRANT_MAP`` consistent with the policy: the I, UC and UD
entries holdable, and the S entry holdable exactly when ``can_hold_s`` is set.
A grant of a state whose holdable bit is clear is still sent with the mapped
native state, and is recorded as a protocol error (GRANT). A table may be
written only while its port is outside the domain, so no slice ever sees a
table change under traffic.

When ``silent_evict`` is set the adapter answers an EVICT from the port in the
domain itself with COMP and the slices never see it. An EVICT from outside
the domain is refused with ERR (DOMAIN) like any caching request. Presence bits of that port are then a
superset of its lines, and a snoop that finds no line is a normal answer.

The reset tables describe the two cluster types of the SoC:

===========  ============================  ============================
native code  MESI request                  MEI request
===========  ============================  ============================
0            RD_SHARED (READ_SHARED)       RD (READ_SHARED)
1            RD_UNIQUE (READ_UNIQUE)       RD_EXCL (READ_UNIQUE)
2            RD_ONCE (READ_ONCE)           RD_NC (READ_ONCE)
3            UPGRADE (CLEAN_UNIQUE)        WB (WRITE_BACK)
4            WB (WRITE_BACK)               EVICT (EVICT)
5            EVICT (EVICT)                 WR_FULL (WRITE_FULL)
6            WR_FULL (WRITE_FULL)          WR_PARTIAL (WRITE_PARTIAL)
7            WR_PARTIAL (WRITE_PARTIAL)    AMO (ATOMIC)
8            AMO (ATOMIC)                  CLEAN (CLEAN_SHARED)
9            CLEAN (CLEAN_SHARED)          FLUSH (CLEAN_INVALID)
10           FLUSH (CLEAN_INVALID)         INVAL (MAKE_INVALID)
11           INVAL (MAKE_INVALID)          unmapped
12 to 15     unmapped                      unmapped
===========  ============================  ============================

=================  ===================  ===================
canonical          MESI                 MEI
=================  ===================  ===================
state I            I (0)                I (0)
state S            S (1)                not holdable
state UC           E (2)                E (1)
state UD           M (3)                M (2)
SNP_SHARED         SNP_TO_S (0)         SNP_INV_DATA (0)
SNP_CLEAN          SNP_CLEAN (1)        SNP_CLEAN (1)
SNP_UNIQUE         SNP_INV_DATA (2)     SNP_INV_DATA (0)
SNP_INVALID        SNP_INV (3)          SNP_INV (2)
can_hold_s         1                    0
read_nonalloc      0                    0, or 1 on ports 4 and 5 (large) and
                                        port 2 (small)
silent_evict       0                    0
unshared_uc        1                    1
=================  ===================  ===================

A MEI cluster cannot downgrade to S, so its snoop map sends SNP_SHARED as an
invalidation with data. A MESI read to a line that a MEI cluster owns
therefore takes the data and leaves the MEI cluster in I.

Flows
~~~~~

Every request is looked up once in its slice's snoop filter, and the lookup
decides the whole flow. We use these names:

* ``r`` is the requesting port, ``D`` the set of caching ports in the
  coherence domain, ``P`` the presence vector of the matching entry.
* ``H``, the other holders, is ``P & D`` without ``r``.
* The lookup is **lost** when the set's lost flag is set and no valid way
  matches. Then ``H`` is every port of ``D`` but ``r``, and each of them is a
  possible dirty owner.
* The lookup is **none** when no valid way matches in a set that is not lost,
  or when ``H`` is empty.
* The lookup is **shared** when the entry is S and ``H`` is not empty, and
  **owned** when the entry is UC or UD and ``H`` is not empty.

Rules common to every flow:

* Snoops go to the ports of ``H`` only. They never go to ``r`` or to a port
  outside ``D``, with one exception: a READ_ONCE from a port of ``D`` that is
  itself the owner of the line (see READ_ONCE).
* Memory is read in parallel with the snoops when no snoop can return data
  (lookup none or shared). Otherwise it is read only after every snoop has
  answered without data.
* Snoop data is forwarded to the requester from the line buffer. Dirty snoop
  data is always written to memory as well. For a WRITE_PARTIAL or an ATOMIC
  it reaches memory inside the merged line, in one write, and is never
  written on its own.
* A response with data, or a dataless grant, is sent only after every snoop of
  the request has been answered.
* COMP is sent after the AXI write response of the request's last memory
  write, or, without a memory write, after the last snoop response or write
  data it waits for.
* The line stays pending until the request is finished: its comp-ack received,
  its last memory write answered and every snoop answered. Requests to a
  pending line wait and run one at a time, in the order in which they reached
  the filter.
* The filter entry is written once per request, when the lookup is decided.
* Every response or data message to ``r`` carries the request's ``txn``.

Each table row gives the snoops, the memory access, what ``r`` receives and the
filter write. "Allocate" means a new entry is written on a miss, and may take
a victim.

READ_SHARED:

.. list-table::
   :header-rows: 1
   :widths: 24 18 18 20 20

   * - lookup and policy of ``r``
     - snoops
     - memory
     - ``r`` receives
     - filter write
   * - none
     - none
     - read
     - data, UC if ``unshared_uc`` or not ``can_hold_s``, else S
     - granted state, {r}, allocate
   * - shared, ``can_hold_s``
     - none
     - read
     - data, S
     - S, ``P`` and r
   * - shared, not ``can_hold_s``, not ``read_nonalloc``
     - SNP_INVALID to H
     - read in parallel
     - data, UC
     - UC, {r}
   * - shared, not ``can_hold_s``, ``read_nonalloc``
     - none
     - read
     - data, I
     - none
   * - owned, ``can_hold_s``
     - SNP_SHARED to H
     - read if no data came
     - data, S
     - S, r and every port of H that can hold S
   * - owned, not ``can_hold_s``, not ``read_nonalloc``
     - SNP_UNIQUE to H
     - read if no data came
     - data, UC
     - UD, {r}
   * - owned, not ``can_hold_s``, ``read_nonalloc``
     - SNP_CLEAN to H
     - read if no data came
     - data, I
     - none
   * - lost, ``can_hold_s``
     - SNP_SHARED to H
     - read if no data came
     - data, S
     - S, every port of D, allocate
   * - lost, not ``can_hold_s``, not ``read_nonalloc``
     - SNP_UNIQUE to H
     - read if no data came
     - data, UC
     - UD, {r}, allocate
   * - lost, not ``can_hold_s``, ``read_nonalloc``
     - SNP_CLEAN to H
     - read if no data came
     - data, I
     - none

READ_UNIQUE, and CLEAN_UNIQUE where it runs as a read unique:

.. list-table::
   :header-rows: 1
   :widths: 24 18 18 20 20

   * - lookup
     - snoops
     - memory
     - ``r`` receives
     - filter write
   * - none
     - none
     - read
     - data, UC
     - UD, {r}, allocate
   * - shared
     - SNP_INVALID to H
     - read in parallel
     - data, UC
     - UD, {r}
   * - owned
     - SNP_UNIQUE to H
     - read if no data came
     - data, UC
     - UD, {r}
   * - lost
     - SNP_UNIQUE to H
     - read if no data came
     - data, UC
     - UD, {r}, allocate

CLEAN_UNIQUE gets a dataless GRANT only when the set is not lost, the entry is
S and ``r`` is present in it. It then sends SNP_INVALID to ``H``, answers GRANT
UC after the last acknowledge and writes UD, {r}. In every other case,
including every CLEAN_UNIQUE to a set whose lost flag is set (hit or miss), it
runs as READ_UNIQUE and ``r`` receives the line with data. In a lost set it
sends SNP_UNIQUE to every port of ``D`` but ``r``, whatever the lookup found. A
requester that sent CLEAN_UNIQUE must therefore accept either a GRANT or data.

READ_ONCE never allocates and never writes the filter:

.. list-table::
   :header-rows: 1
   :widths: 24 18 18 20 20

   * - lookup
     - snoops
     - memory
     - ``r`` receives
     - filter write
   * - none or shared
     - none
     - read
     - data, I
     - none
   * - owned or lost
     - SNP_CLEAN to H
     - read if no data came
     - data, I
     - none
   * - entry UC or UD naming ``r`` alone, ``r`` in ``D``
     - SNP_CLEAN to r
     - read if no data came
     - data, I
     - none

A cluster should not read a line it holds with READ_ONCE. When it does while
it owns the line, the home snoops the requester itself, so the data it returns
is never older than the requester's own dirty copy. The requester answers that
snoop from its present state (rule 6 of the cluster rules), and its copy is
left as SNP_CLEAN leaves it.

WRITE_BACK always gets GO, and its data is always taken. Whatever the lookup
found, the data is written to memory if and only if ``cancel`` is 0 and
``dirty`` is 1, and COMP follows. A write-back that lost a race to a snoop
always carries ``cancel`` 1, because the snoop that removed the port's bit
invalidated the line or took its dirty data. The filter write drops ``r`` if it
is present, and the state becomes I when no port is left. If ``r`` is not
present (a lost race, or a miss in a lost set), nothing is written.

EVICT is answered with COMP. If ``r`` is present the write drops it, and the
state becomes I when no port is left. If ``r`` is not present (the evict lost
a race), nothing is written.

Non-caching writes. The requester must not hold the line. GO is sent after
every snoop has been answered and, when a snoop answered with data, after both
beats of that data have arrived. COMP is sent after the memory write response.

.. list-table::
   :header-rows: 1
   :widths: 18 20 42 20

   * - request, lookup
     - snoops
     - memory
     - filter write
   * - WRITE_FULL, none
     - none
     - write the line
     - I if an entry matched
   * - WRITE_FULL, other
     - SNP_INVALID to H
     - write the line
     - I, none if lost
   * - WRITE_PARTIAL, none or shared
     - SNP_INVALID to H
     - write with the data's byte enables, no read
     - I if an entry matched
   * - WRITE_PARTIAL, owned or lost
     - SNP_UNIQUE to H
     - if dirty data came, the write data merged over it, written as a full
       line, else as the row above
     - I, none if lost

ATOMIC. The requester must not hold the line. The home gathers the old line
(SNP_INVALID to ``H`` with a parallel memory read for none or shared,
SNP_UNIQUE to ``H`` and a memory read only if no data came for owned or lost),
sends the old line to ``r`` as data with grant I, and sends GO once both beats
of it have been read from the home's buffer. The operand arrives as
WRITE_DATA and the arithmetic is done in the home. The new value is written to
memory with the operand's byte strobes, or as the full merged line when the
old line came dirty from a snoop. COMP follows the memory write response and
the requester's COMP_ACK for the old line. The filter write is I if an entry
matched, none if lost. The old line is read out before GO because the home
computes the new value in place in its line buffer. The old line travels on
DAT and GO on RSP, so at the port they may arrive in either order, and a
cluster must accept both orders. COMP always arrives after both beats of the
old line.

A port outside the domain issues atomics as non-caching requests and
acknowledges the old line like any other requester, so its COMP also comes
after the old line. Inside the home, an atomic from a requester that sends no
COMP_ACK (an I/O port, although the I/O bridges issue no atomics) has its
COMP held until the second beat of the old line has left the slice toward
that port.

When the old line came from memory with an error response, it is sent with
``err`` set like any read data with an error, GO and COMP are sent as usual,
and the write data is taken and dropped. Nothing is written to
memory, so the line keeps whatever the memory controller holds, and COMP
follows the write data and the COMP_ACK. The requester learns from ``err``
that its atomic had no effect.

Maintenance requests come from any port, inside or outside the domain. The
requester must first clean or invalidate its own copy as the request needs,
because the home never snoops ``r``.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - request
     - lookup
     - snoops
     - memory
     - filter write
   * - CLEAN_SHARED
     - none or shared
     - none
     - none
     - none
   * - CLEAN_SHARED
     - owned or lost
     - SNP_CLEAN to H
     - write dirty data
     - none
   * - CLEAN_INVALID
     - none
     - none
     - none
     - I if an entry matched
   * - CLEAN_INVALID
     - shared, owned or lost
     - SNP_UNIQUE to H
     - write dirty data
     - I, none if lost
   * - MAKE_INVALID
     - none
     - none
     - none
     - I if an entry matched
   * - MAKE_INVALID
     - shared, owned or lost
     - SNP_INVALID to H
     - none, dirty data is discarded
     - I, none if lost

Each maintenance request ends with COMP. A CLEAN_SHARED or CLEAN_INVALID that
wrote dirty data sends it after the write response, so the data is in memory
when the requester sees COMP. Without a memory write, COMP follows the last
snoop answer and both beats of any clean data a snoop returned.

Victims and back-invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An allocation takes, in this order, an invalid way, a way whose presence
vector masked with ``D`` is empty, or the pseudo-LRU way. A way whose line is
in use by a running request is never taken. When all 16 ways are in use, the
request waits and looks up again after a request in that set finishes. Nothing
of this is seen at the ports except latency.

A victim whose presence vector masked with ``D`` is not empty is
back-invalidated. Its owner gets SNP_UNIQUE (victim UC or UD), its sharers
SNP_INVALID (victim S). The snoops carry the requester's home tag and
the victim's address, and run in parallel with the requester's memory read.
Dirty victim data is written to memory. The requester's data and grant do not
wait for the victim. The victim line stays pending until its last snoop is
answered and its memory write, if any, has its write response, so a request
to the victim line waits until then.

A miss in a lost set snoops every port of ``D`` but ``r`` first, forwards or
writes the data it gets, and only then back-invalidates its victim. The victim
way stays reserved meanwhile.

Message sequences
~~~~~~~~~~~~~~~~~

Each line is sender, channel and message. ``r`` is the requester, ``o`` an
owner, ``s`` a sharer, ``H`` the home and ``M`` memory. Lines at one indent
level may happen in either order.

Read shared, miss::

    r  REQ  READ_SHARED txn
    H  AR   line (M)
    M  R    two beats
    H  DAT  two beats, state S or UC per the table
    r  RSP  COMP_ACK htag

Read shared, owned by o, dirty::

    r  REQ  READ_SHARED
    H  SNP  SNP_SHARED to o (native SNP_TO_S on MESI, SNP_INV_DATA on MEI)
    o  RSP  SNP_RESP had_line=1 data=1 dirty=1 keep=1 (0 on MEI)
    o  DAT  two beats SNOOP_DATA dirty=1
        H  DAT  two beats to r, state S
        H  AW, W  line to memory
    r  RSP  COMP_ACK
    M  B    write response, the line is released after both

If ``o`` had dropped the line (silent eviction) it answers had_line=0 data=0
and the home reads memory after the response.

Read unique, shared by s1 and s2::

    r  REQ  READ_UNIQUE
        H  SNP  SNP_INVALID to s1 and s2
        H  AR   line
    s1 RSP  SNP_RESP data=0
    s2 RSP  SNP_RESP data=0
    M  R    two beats, held in the read buffer until both answers are in
    H  DAT  two beats, state UC
    r  RSP  COMP_ACK

Read once, owned by o::

    r  REQ  READ_ONCE
    H  SNP  SNP_CLEAN to o
    o  RSP  SNP_RESP data=1 dirty=d keep=1
    o  DAT  two beats
        H  DAT  two beats to r, state I
        H  AW, W  if d=1
    r  RSP  COMP_ACK

Non-allocating read under the MEI policy, line shared by MESI ports. The MEI
port has ``can_hold_s`` 0 and ``read_nonalloc`` 1::

    r  REQ  RD (READ_SHARED)
    H  AR   line
    H  DAT  two beats, state I (native I)
    r  RSP  COMP_ACK

The sharers keep their copies and the filter is not written. With
``read_nonalloc`` 0 the same request sends SNP_INVALID to the sharers and
grants E (UC).

Upgrade granted without data, r and s share the line::

    r  REQ  CLEAN_UNIQUE
    H  SNP  SNP_INVALID to s
    s  RSP  SNP_RESP data=0
    H  RSP  GRANT state UC (native E) htag
    r  RSP  COMP_ACK

Upgrade answered with data. r and s share the line and both upgrade. s's
request reaches the filter first::

    r  REQ  CLEAN_UNIQUE      s  REQ  CLEAN_UNIQUE
    H  SNP  SNP_INVALID to r (for s)
    r  RSP  SNP_RESP had_line=1 data=0   r drops to I, its upgrade still pending
    H  RSP  GRANT UC to s
    s  RSP  COMP_ACK          s may now write the line
    H  SNP  SNP_UNIQUE to s (for r, r is no longer present)
    s  RSP  SNP_RESP data=1 dirty=1
    s  DAT  two beats
        H  DAT  two beats to r, state UC
        H  AW, W  line to memory
    r  RSP  COMP_ACK

Write-back::

    r  REQ  WRITE_BACK
    H  RSP  GO htag
    r  DAT  two beats WRITE_DATA dirty=1 cancel=0
    H  AW, W  line
    M  B
    H  RSP  COMP

Write-back that lost the race to a snoop. r owns the line dirty and sends a
write-back while q's read unique is already running::

    r  REQ  WRITE_BACK        (waits behind q's request)
    H  SNP  SNP_UNIQUE to r (for q)
    r  RSP  SNP_RESP data=1 dirty=1   from the write-back buffer, the
    r  DAT  two beats                 write-back is now cancelled
    ... q's request finishes, the entry is UD {q}
    H  RSP  GO (for r)
    r  DAT  two beats WRITE_DATA cancel=1
    H  RSP  COMP                      nothing written, filter unchanged

Write-back cancelled by a snoop in a lost set. The lookup misses and the data
decides: with ``cancel`` 1 nothing is written, so stale data never overwrites
a newer value, and with ``cancel`` 0 the data is written, so the only dirty
copy is not lost.

Evict::

    r  REQ  EVICT
    H  RSP  COMP

On a port with ``silent_evict`` set the adapter sends COMP itself.

Write unique, full or partial, line dirty in o::

    r  REQ  WRITE_PARTIAL
    H  SNP  SNP_UNIQUE to o (SNP_INVALID for WRITE_FULL)
    o  RSP  SNP_RESP data=1 dirty=1
    o  DAT  two beats
    H  RSP  GO htag
    r  DAT  two beats WRITE_DATA, byte_en marks the bytes written
    H  AW, W  the merged line
    M  B
    H  RSP  COMP

With no dirty copy the write goes to memory with the data's byte enables as
strobes. A beat with no byte enable set is still sent, as a beat with all
strobes low.

Atomic::

    r  REQ  ATOMIC addr size=2 or 3 amo
        H  SNP  SNP_INVALID or SNP_UNIQUE to H
        H  AR   line (in parallel only if no snoop can return data)
    ... old line in the home
    H  DAT  two beats to r, the old line, state I
    H  RSP  GO htag   once both beats are read from the buffer, so it may
                      reach r before the old line
        r  RSP  COMP_ACK  once the old line has arrived
        r  DAT  two beats WRITE_DATA, operand at its address, after GO
    H  AW, W  new value
    M  B
    H  RSP  COMP      after B and COMP_ACK, then the line is released

The operand is ``2^size`` bytes at ``addr``, little-endian, in beat
``addr[5]`` at byte offset ``addr[4:0]``. ``addr`` must be aligned to the
operand size. The other bytes of the write data are ignored. The old value is
read from the same bytes of the returned line. The operations are those of the
RISC-V A extension on 32-bit (``size`` 2) or 64-bit (``size`` 3) operands:

====  =====  ===============================
amo   name   new value
====  =====  ===============================
0     SWAP   operand
1     ADD    old + operand, wrapping
2     AND    old & operand
3     OR     old | operand
4     XOR    old ^ operand
5     MIN    signed minimum
6     MAX    signed maximum
7     MINU   unsigned minimum
8     MAXU   unsigned maximum
====  =====  ===============================

Clean shared, owned by o::

    r  REQ  CLEAN_SHARED
    H  SNP  SNP_CLEAN to o
    o  RSP  SNP_RESP data=1 dirty=1 keep=1
    o  DAT  two beats
    H  AW, W  line
    M  B
    H  RSP  COMP

Clean invalid and make invalid run the same way with SNP_UNIQUE and
SNP_INVALID to every holder, and write the entry I. Make invalid writes
nothing to memory.

Back-invalidation during a read miss, victim v dirty in o::

    r  REQ  READ_UNIQUE (miss, victim v)
        H  AR   line
        H  SNP  SNP_UNIQUE v to o
    o  RSP  SNP_RESP data=1 dirty=1
    o  DAT  two beats of v
    H  AW, W  v
    M  R    two beats
    H  DAT  two beats to r, state UC
    r  RSP  COMP_ACK
    M  B    (v released)

Completion acknowledge
~~~~~~~~~~~~~~~~~~~~~~

Every response that carries data on outbound DAT (a read, a non-allocating
read, an atomic result) and every dataless GRANT is acknowledged by the
requester with COMP_ACK, carrying the home tag of the response, after it has
received both beats or the GRANT. The home keeps the line pending until the
COMP_ACK arrives. A later snoop to that line is therefore launched only after
the requester has its data. COMP, GO, RETRY, CREDIT and ERR are never
acknowledged.

A home tag is free for a new request once its tracker has sent its last
response or data, before that request's COMP_ACK has arrived. The new
request's snoops, back-invalidations included, can therefore reach a port
while a COMP_ACK under the same home tag is still owed, and its GO or COMP can
reach a port ahead of the older request's data. The home never owes a port two
COMP_ACKs under one home tag: no data response or dataless GRANT goes to a
port under a home tag while that port still owes a COMP_ACK for it. The home
matches a COMP_ACK to its request by port and home tag.

Retry, credit grants and quality of service
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slice takes a request only if it can give it a tracker. Class 3 is the
highest. A request of class ``c`` gets a tracker if the free trackers, less
the number of trackers reserved for credit grants, outnumber the sum of
``QOS_RESERVE.CLASSk`` over the classes ``k`` above ``c``. The top class can
therefore take the last free tracker, and ``QOS_RESERVE.CLASS0`` has no effect.
A request that gets no tracker is answered with RETRY, which names
the credit type: its slice and class. The slice counts the retried requests of
each port and class.

When retried requests are counted, the slice reserves a tracker for one port
and class and sends CREDIT with that slice and class to the port. A
reservation is a count per port and class, not a particular tracker. The
slice grants one by the same rule as it admits a new request of the grant's
class, so the free trackers never fall below the reservations held. A tracker
normally frees once its last response or data has left it, without waiting
for the COMP_ACK, whose line stays pending in the slice. The port re-sends one
of its retried requests of that slice and class with ``granted`` set. That
request takes any free tracker without the class check, uses up one
reservation and is never retried again. It always finds a free tracker, and
it goes ahead of every new request at the slice input that is not urgent
(see Arbitration). Its flow is the
ordinary one.

Rules for the port:

* A retried request stays outstanding with its ``txn``. It is re-sent only
  after a CREDIT of its slice and class, and never before.
* Each CREDIT is used by exactly one re-send. Which retried request of that
  type is re-sent is the port's choice.
* A request with ``granted`` set and no credit grant held for its port, slice
  and class is answered with RETRY, like a request that found no tracker, and
  is recorded as a protocol error (RESEND).
* A re-send with ``granted`` set that the home answers without a slice (ERR
  for an OPCODE, DOMAIN or ATOMIC error, or COMP for a silent EVICT) still
  uses up its credit grant. The reservation returns to the pool of its slice,
  as it would after a link loss. Such a re-send with no credit grant held is
  recorded as RESEND as well, after its own error. A re-send with ``granted``
  set that the home drops for want of a REQ credit (CREDIT) uses up its
  credit grant in the same way, and its reservation returns to the pool of
  the slice that its address selects. Such a re-send with no credit grant
  held is also recorded as RESEND, with ``TAG`` 0 and ``OPCODE`` 0, after its
  CREDIT error, unless 64 such re-sends of its slice and class (32 on the
  small build) already wait to be returned and none of them is returned in
  the same cycle. The request of a re-send dropped
  so is never answered, so it stays outstanding for the LINK rule until the
  link falls. A port that keeps these rules never re-sends a silent EVICT,
  because ``SILENT_EVICT`` changes only while the port is outside the domain,
  where an EVICT is a DOMAIN error.
* A CREDIT always follows, on the same channel, the RETRY that it answers.

Arbitration. Each cycle a slice takes at most one operation. Woken and
replayed requests win over port requests, and internal operations (debug read,
lost-flag clear, exit sweep) get at least one slot in four. Granted re-sends
win over new requests. Among new requests at the slice input the highest class
wins, with round robin between the ports
of one class. A request that has waited at the slice input for
``QOS_AGING.LIMIT`` cycles or more promotes its class: promoted classes are
served first, the highest of them first. A request that has waited twice
``QOS_AGING.LIMIT`` cycles (255 at most) becomes urgent. Urgent requests are
served one port at a time, in round robin, ahead of granted re-sends,
promoted classes and new requests. While the chosen urgent request waits for
its set to clear, no other port request is taken. Reruns and internal
operations keep their rules.

Credit grants go to class 3 first, with round robin between ports. Credit
grants of the lower classes age. A port and class with retried requests ages
from the slice-input cycle of its oldest waiting request, and starts again
only when every retried request of it has a credit grant. Once it has aged
``QOS_AGING.LIMIT`` cycles, it takes credit grants by the reservation rule of
the class above its own, and by that of class 2 at most (an aged class 0 is
held back from the reservations of classes 2 and 3, an aged class 1 or 2 from
that of class 3). The oldest aged port and class gets the next credit grant
after class 3, the lowest class and port first on a tie. Once the oldest
aged port and class has aged twice ``QOS_AGING.LIMIT`` cycles (255 at most),
it is overdue and takes the next credit grant that its class is admitted
for, ahead of class 3. While the free
trackers do not yet admit it, no other port and class below class 3 gets a
credit grant and new requests below class 3 are answered with RETRY. A full
response path of its port holds back no other grant. Otherwise a credit grant goes to the highest
class with retried requests that the reservation rule admits, with round
robin between ports. A limit of 0 turns aging off for both, and with it
urgent requests and the credit grants ahead of class 3. The order between
requests beyond these rules is free.

The targets for the waiting time are measured by the saturation test and are
given in the verification plan.

Coherence entry and exit
~~~~~~~~~~~~~~~~~~~~~~~~

Each caching port has a four-phase handshake, ``cl_hn_coh_req`` from the
cluster and ``hn_cl_coh_ack`` from the home, which is used only while the link
is up. ``cl_hn_coh_req`` is ignored while the link is down.

Entry. The cluster raises ``cl_hn_coh_req`` with an empty cache. The home adds
the port to the domain in every slice at once (state ENTERING) and then raises
``hn_cl_coh_ack`` (state IN). The cluster may send caching requests once it
has seen the acknowledge. Snoops can reach it from the cycle in which the port
joins the domain, which is before the acknowledge, so the cluster answers
snoops at every time the link is up.

Exit. The cluster completes every request of its own, writes back its dirty
lines, evicts its clean lines (unless its port evicts silently) and lowers
``cl_hn_coh_req``. The home masks the port out of the domain in every slice at
once (state EXITING), so no new snoop goes to it. The home then clears the
port's presence bits in every set (the exit sweep), waits until no slice
counts the port busy (as defined under the link handshake), and lowers
``hn_cl_coh_ack`` (state OUT). The cluster must answer every snoop that
reaches it until then.

The sweep of a slice visits every set once, through the pipeline and its set
interlock, and takes at most 8 cycles per set (8,192 cycles in the large
build, 4,096 in the small build). It starts at most 8 cycles after the home
samples ``cl_hn_coh_req`` low, and only after the mask is in force
for every lookup that has not yet decided, so no lookup can give the port a
presence bit in a set the sweep has already passed. When a second port starts
to exit while a sweep is running, that port gets a full pass of its own, which
may start at any set. ``hn_cl_coh_ack`` falls at most 16 cycles after the
later of two events: the end of every slice's sweep, and the last cycle in
which a slice counts the port busy.

The sweep clears the bit of the exiting port in every way of a set at once.
An entry left with no presence bit becomes I, so an owner entry of the port
becomes I and so does a shared entry that it alone held. An entry that also
names other ports keeps its state and their bits. Errors found in the swept
set are handled as for a lookup: corrected words are written back, and an
uncorrectable way is invalidated, sets the lost flag and is recorded.

An entry that still names the port after its exit is an exit error when the
port's clean evictions reach the filter: it is recorded in the port's
``EXERR`` record and the sweep clears the bit. For a port with
``silent_evict`` set the bit is cleared without an error. The same check runs
on every lookup that hits such an entry, and on every victim, so a line is
reported even when traffic reaches it before the sweep. Such a lookup drops
the bit in its filter write if it has one, and a line met again before the
sweep is counted again. Any data the port still held is lost. In a set whose
lost flag was already set when the sweep or lookup read it, presence bits name
every port of the domain by design, so an entry there that names the port is
cleared without an error.

Outside the domain a port may send only non-caching requests (READ_ONCE,
WRITE_FULL, WRITE_PARTIAL, ATOMIC and the three maintenance requests). A
caching request from outside is refused with ERR (protocol error DOMAIN).

A change of ``cl_hn_coh_req`` out of sequence (a fall during ENTERING, a rise
during EXITING) is a protocol error (COH) and is ignored until the handshake
reaches the state that expects it.

Rules a cluster must keep
~~~~~~~~~~~~~~~~~~~~~~~~~

#. Answer every snoop, at any time while the link is up, without waiting for
   any of its own requests. Every snoop gets exactly one SNP_RESP.
#. Sink every response and data message for its own outstanding requests.
#. Send write-back, write and atomic data only after GO, with the home tag
   from the GO. The GO of an atomic may arrive before or after the old line.
#. While a write-back waits for its GO, answer snoops to the line from the
   write-back buffer. A snoop that invalidates the line or takes its dirty data
   (SNP_SHARED, SNP_CLEAN, SNP_UNIQUE on a dirty line, any SNP_INVALID) drops
   the line to I and marks the write-back cancelled, and the later write data
   carries ``cancel`` 1. Once the write data has been sent, answer snoops to
   the line as I.
#. Drop a clean line when sending EVICT, and answer later snoops as I.
#. Answer a snoop to a line with its own request outstanding from its present
   state. The request has not been granted yet.
#. A holder in S answers with no data. A holder in E or M answers SNP_SHARED,
   SNP_CLEAN and SNP_UNIQUE with data, ``dirty`` telling whether it was
   modified, and SNP_INVALID without data.
#. Set the response flags consistently: ``data`` only with ``had_line``,
   ``dirty`` only with ``data``, ``keep`` only after SNP_SHARED (on a port
   that can hold S) or SNP_CLEAN, and never ``data`` after SNP_INVALID.
#. Keep every retried request and re-send it only on a CREDIT of its type, as
   described under retry.
#. Send COMP_ACK after every data response and dataless GRANT.
#. Have at most one request outstanding per line, with ``txn`` values unique
   among its outstanding requests.
#. Send CLEAN_UNIQUE only for a line held in S, and accept either a GRANT or
   data in answer.
#. Send non-caching writes and atomics only for lines it does not hold, and
   clean or invalidate its own copy before a maintenance request.
#. Enter the domain with an empty cache, and leave it only after completing
   every request and cleaning its cache as described under exit.
#. Drop the link acknowledge on its own only outside the domain with nothing
   outstanding, and follow the link handshake after the home drops its link
   request.

I/O ports
---------

Each I/O port is an AXI4 slave with 256-bit data, 40-bit addresses and 8-bit
IDs. The bridge behind it splits every burst into line requests (READ_ONCE for
reads, WRITE_FULL or WRITE_PARTIAL for writes) and sends them through the
same slices as the caching ports, so I/O accesses are coherent with every
cache. An I/O port is never a holder and is never snooped.

* **Bursts.** INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 or 16
  beats with an address aligned to the size, and FIXED bursts of 1 to 16 beats.
  Every line that a burst touches becomes one line request. A FIXED burst
  touches one line and makes one line request. The data of a FIXED read
  answers every beat, and the beats of a FIXED write are merged in beat order,
  a later beat's strobed bytes replacing an earlier one's, before the line is
  sent.
* **Sizes.** ``AxSIZE`` 0 to 5 (1 to 32 bytes per beat). Narrow beats use the
  byte lanes that AXI assigns to their address.
* **Strobes.** A line whose bytes are all written by the burst with every
  strobe set becomes WRITE_FULL. Any other line with at least one strobe set
  becomes WRITE_PARTIAL with the strobes as byte enables. A line with no strobe
  set makes no request.
* **Write data.** The bridge sends a write line request only when every write
  beat of that line is in its own buffer. It never has two writes to one line
  in flight at once.
* **Order.** Read data of one ID returns in request order, and write responses
  of one ID in request order. Different IDs complete in any order on R and on
  B, so a slow burst holds back only the later bursts of its own ID. The beats
  of one read burst return in beat order. Read bursts of different IDs may
  interleave on R, but only at line boundaries. A burst gives R to another
  ID only after a beat whose next beat lies in another 64-byte line, so no
  beat of another ID comes between two beats of one line of a burst. The
  first line of a WRAP burst that starts inside it may be split by beats of
  another ID between its part before the wrap and its part after it. A FIXED
  burst and a burst that breaks the rules are never interleaved. ``RLAST``
  marks the last beat of each burst. Two rules hold a line request back, and
  no other does:

  - A read line request waits while an earlier read with the same ID to the
    same line is outstanding (until both beats of that earlier line have
    reached the bridge), so same-ID reads of one location never see values go
    backwards.
  - A write line request waits while an earlier write of the same line from
    the same bridge is in flight (until its COMP or ERR), so writes to one line
    keep AW order.

  A line request that waits does so in its own buffer entry. The bridge goes
  on splitting bursts and sending the line requests of other lines and IDs,
  so apart from these two rules the line requests of one bridge reach the
  slices in any order. Reads and writes are not ordered against each other: a
  master that needs a read to see its write waits for the write response.
* **Completion.** The write response is sent when every line of the burst has
  completed. It is OKAY even when a memory write of the burst got an error
  response, because COMP carries no error. That error is reported in the
  slice's ``MERR`` record and interrupt only.
* **QoS.** The class of every line request is ``AxQOS[3:2]``. ``AxCACHE`` and
  ``AxPROT`` are ignored.
* **Exclusives.** A read with ``AxLOCK`` set is performed as a normal read and
  answered OKAY. A write with ``AxLOCK`` set is not performed and is answered
  OKAY. The master sees that every exclusive access fails.
* **Retry** is handled inside the block. The master sees only latency.
* **Flow control.** The bridge holds ``AWREADY``, ``WREADY`` and ``ARREADY``
  low while its buffers are full, and during reset and init. ``RVALID`` and
  ``BVALID`` are low in reset.
* **Limits.** Each bridge holds at most 16 read bursts and 8 write bursts that
  it has accepted and not yet answered (a read burst until the handshake of
  its last beat on R, a write burst until its response is valid on B), 128
  read line requests whose beats have not yet left for the R output queue of
  three beats, and 64 write line requests without their completion. ``ARREADY`` or ``AWREADY`` stays low while the burst
  limit is reached. A read burst whose lines find the read line limit
  reached is taken and waits inside the bridge.
  ``WREADY`` stays low only on a beat that closes a line (the beat that leaves
  the line or the last beat of the burst) while
  the write line limit is reached. A beat that stays inside its
  line is always taken once its burst's AW has been accepted.
* **Throughput.** A bridge carries one beat per cycle on R and one on W with
  four IDs interleaved, in bursts of eight full lines (``AxSIZE`` 5) in
  class 3, with a line held behind an earlier access of its own among them,
  no stall at the master and memory at a fixed latency of 100 cycles. The rate is counted
  from the first beat on the channel to the last (``tb_top_io_ids``).
* **Write beats.** A write burst ends after ``AWLEN + 1`` beats. ``WLAST`` is
  not checked. A wrapping write that starts inside a line and comes back to it
  makes one line request for that line, sent after the burst's last beat.

A burst that breaks the AXI rules is not performed and is answered SLVERR, and
a protocol error (AXI) is recorded: ``AxSIZE`` above 5, an INCR burst that
crosses a 4 KiB boundary, a WRAP burst of another length or with an unaligned
address, or a FIXED burst of more than 16 beats. Its write data is taken and
dropped. A read whose line came back from memory with an error on either beat
is answered SLVERR on every beat of that line, with the data that memory
returned, so the bridge returns the beats of a line only once both of its
memory beats are in. A line request that a
slice refuses with ERR (a request type that the slices do not serve) is
answered like a memory error: SLVERR with zero data on the beats of its line
for a read, and a SLVERR write response for the burst of a write.

When a read and a write burst both break the rules in one cycle, both errors
are recorded in that cycle, the read ahead of the write, and both are
counted.

Memory ports
------------

Each slice has an AXI4 master port with 256-bit data and 6-bit IDs.

* Every read and write is a two-beat INCR burst at the line address:
  ``AxLEN`` 1, ``AxSIZE`` 5, ``AxBURST`` INCR, address bits 5:0 zero.
* The ID is the index of the tracker that issued the access, 0 to 63 in the
  large build and 0 to 31 in the small build.
* A full-line write has every strobe set. A partial write or an atomic result
  without a dirty copy carries the written bytes as strobes, and a beat may
  have no strobe set. Every byte whose strobe is low carries zero.
* Reads of different IDs may return in any order, and their beats may be
  interleaved. Beats of one read return in order with ``RLAST`` on the second.
* ``hn_mem_r_ready`` and ``hn_mem_b_ready`` are high in every cycle after
  reset. Read data always has a place in the slice.
* A tracker has at most one read and at most two writes outstanding. Its
  writes share its ID and complete in order, as AXI requires.
* One line never has a read and a write, or two writes, outstanding at once
  on its memory port.
* A line is released only after its last write has its write response, so the
  memory controller must send B only once the write is seen by every later
  read. The port has no ``AxLOCK``, ``AxCACHE``, ``AxPROT`` or ``AxQOS``
  signals. The controller must treat every access as normal, non-cacheable and
  non-bufferable.

An error response (SLVERR or DECERR) on R or B is recorded in the slice's
``MERR`` record and raises the MERR interrupt. Read data with an error is still
delivered, with ``err`` set on both outbound DAT beats of a line whose
memory read had an error on either beat (SLVERR on every beat of that line at
an I/O port), and the flow goes on as usual, except that an
atomic whose old line had an error writes nothing (see ATOMIC). A write that
gets an error completes as usual, and its line is released. The home keeps no
copy of the data, so the line's content in memory is then whatever the memory
controller left, and software learns of it from the ``MERR`` record, which
holds the line address of reads and writes alike. Poison propagation and
containment are not part of this version.

Register map
------------

The register block is an APB4 slave with 32-bit data and a 16-bit byte
address (``apb_hn_paddr``). Every access completes in its first access-phase
cycle. ``hn_apb_pready`` is low until the third rising edge of ``clk`` after
``rst_n`` rises, and high in every cycle from then on. The registers are
served during snoop filter init. ``apb_hn_pprot`` is ignored. Reads have no side effects. The address is
decoded and registered in the setup phase, and the read data comes from those
flops in the access phase. A write takes effect in the cycle after its access
phase, so the next access, which can come no earlier, sees it. An event in
the access cycle of a write that clears its record or status bit is kept, as
if the write had taken effect in that cycle.

An access completes with ``hn_apb_pslverr`` high, and a write is then ignored,
in these cases:

* the address is not mapped in this build (an unused offset, a block of a port
  or slice that the build does not have, the table or exit-error registers of
  an I/O port),
* ``apb_hn_paddr[1:0]`` is not zero,
* a write has ``apb_hn_pstrb`` other than ``4'b1111``,
* a write to a translation-table register of a port that is not in the DOWN or
  OUT coherence state,
* a write to ``QOS_RESERVE`` whose four fields add up to more than half the
  trackers of a slice,
* a write to ``DBG_CTRL`` or ``LOST_CLEAR`` while its ``BUSY`` bit is set,
  before ``STATUS.INIT_DONE`` is set, or naming a slice or set that the build
  does not have.

A write to a read-only register or field is ignored without an error. Reserved
bits read as zero and ignore writes.

Access types used below:

======  ==================================================================
type    meaning
======  ==================================================================
RO      read-only
RW      read and write
RWT     read and write while the port is in the DOWN or OUT state, else the
        write is refused with PSLVERR
W1C     set by hardware, cleared by writing 1
WC      cleared by a write of any value
W1P     a write of 1 starts an action, the bit reads as 0
======  ==================================================================

The block has three regions. Per-port and per-slice blocks repeat at a stride
of 0x100.

===============  =========================================================
address          region
===============  =========================================================
0x0000..0x00FF   global registers
0x1000 + 0x100p  port p (caching ports first, then I/O ports)
0x2000 + 0x100s  slice s
===============  =========================================================

Global registers
~~~~~~~~~~~~~~~~

================  ======  =================  ====  ==================================
register          offset  field              type  meaning
================  ======  =================  ====  ==================================
ID                0x000   31:16 PART         RO    0x4948
\                         15:8 MAJOR         RO    1
\                         7:0 MINOR          RO    0
BUILD0            0x004   3:0 CPORTS         RO    caching ports
\                         7:4 IOPORTS        RO    I/O ports
\                         11:8 SLICES        RO    slices
\                         23:16 TRACKERS     RO    trackers per slice
\                         31:24 WAYS         RO    filter ways per set (16)
BUILD1            0x008   15:0 SETS          RO    filter sets per slice
\                         23:16 TAG_BITS     RO    tag bits in a filter entry
STATUS            0x00C   0 INIT_DONE        RO    every slice has finished init
IRQ_STATUS        0x010   6:0                W1C   interrupt causes, see below
IRQ_ENABLE        0x014   6:0                RW    interrupt enables, same bits
CNT_CTRL          0x018   0 ENABLE           RW    counters count while set
\                         1 CLEAR            W1P   clears every counter
QOS_RESERVE       0x020   6:0 CLASS0         RW    no effect, kept for regularity
\                         14:8 CLASS1        RW    trackers per slice held back
                                                   from class 0
\                         22:16 CLASS2       RW    same from classes 0 and 1
\                         30:24 CLASS3       RW    same from classes 0 to 2
QOS_AGING         0x024   7:0 LIMIT          RW    wait in cycles before promotion,
                                                   at the slice input and for
                                                   credit grants, 0 turns
                                                   aging off
DBG_CTRL          0x040   9:0 SET            RW    set to read
\                         19:16 WAY          RW    way to read
\                         25:24 SLICE        RW    slice to read
\                         31 BUSY            RO    read in progress
DBG_ENTRY         0x044   31:0 DATA          RO    entry data word as stored
DBG_ENTRY_CHECK   0x048   6:0 CHECK          RO    entry check bits as stored
DBG_SETSTATE      0x04C   14:0 PLRU          RO    pseudo-LRU bits as stored
\                         15 LOST            RO    lost flag as stored
\                         21:16 CHECK        RO    set-state check bits as stored
LOST_CLEAR        0x050   9:0 SET            RW    set whose lost flag is cleared
\                         25:24 SLICE        RW    slice of that set
\                         31 BUSY            RO    clear in progress
================  ======  =================  ====  ==================================

Reset values: ``IRQ_ENABLE`` 0, ``CNT_CTRL`` 0x1, ``QOS_AGING`` 0x30,
``DBG_*`` and ``LOST_CLEAR`` 0. The build-dependent values are:

================  ============  ============
register          large build   small build
================  ============  ============
ID                0x49480100    0x49480100
BUILD0            0x10400426    0x10200213
BUILD1            0x00160400    0x00180200
QOS_RESERVE       0x04020200    0x02010100
================  ============  ============

Interrupts. ``hn_irq`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is
set. A status bit is set by every event of its kind, whether or not the
matching record is already valid. An event in the cycle of a clearing write
wins, so the bit stays set.

===  =====  ========================================================
bit  name   event
===  =====  ========================================================
0    CE     a correctable snoop filter error was corrected
1    UE     an uncorrectable snoop filter error (entry or set state)
2    PERR   a protocol error at any port
3    MERR   an error response on any memory port
4    EXERR  an entry still names a port after its exit
5    LINK   a caching port link came up or went down
6    COH    a coherence entry or exit handshake completed
===  =====  ========================================================

QoS. Each slice holds back ``QOS_RESERVE.CLASSc`` trackers from the classes
below ``c`` and ages waiting requests by ``QOS_AGING.LIMIT``. The rules are given under
retry and quality of service. A write takes effect in every slice from the
fourth cycle after its access phase and never takes back a tracker that a
class already holds.

Debug read. A write to ``DBG_CTRL`` sends a read of one way and of the set-state
word of one set through the named slice's pipeline, in order with the slice's
other operations. ``BUSY`` is set by the write and clears when the four result
registers hold the raw stored bits. The read neither corrects nor writes back
an error, so software decodes the check bits itself. The code is extended
Hamming over the data word, with the check bits above the data. Check bit
``j`` below the top one is the parity of the data bits whose position in the
Hamming word has bit ``j`` set, data bit ``i`` taking the ``i``-th position
from 3 up that is not a power of two. The top check bit is the parity of the
data word and the other check bits. The data word of an entry
holds the presence vector in its low ``CPORTS`` bits, the canonical state in
the next two bits, the tag in the next ``TAG_BITS`` bits and zeros above. An
entry with state I is invalid, whatever its other bits say.

Lost flag. The lost flag of a set is read with the debug read. A write to
``LOST_CLEAR`` sends an operation through the slice's pipeline that writes the
set-state word of that set with the flag clear and the pseudo-LRU bits
unchanged. Like a lookup, the operation also writes back every way it finds
with a correctable error and invalidates every way it finds with an
uncorrectable one. Such a new uncorrectable error is a new loss, so the flag
is set again and the error is recorded. ``BUSY`` clears when the write is done.
Software clears a flag only after it has cleaned and invalidated every cache
that may hold a line of the set.

Counters. Every counter is 32 bits, read-only, wraps at 2\ :sup:`32`, counts
only while ``CNT_CTRL.ENABLE`` is set, and is cleared by ``CNT_CTRL.CLEAR`` and
by reset. An event in the cycle of a clear is lost.

Per-port registers
~~~~~~~~~~~~~~~~~~

Offsets are from ``0x1000 + 0x100p``. The table registers (``POLICY`` to
``REQ_MAP3``) and the exit-error record exist only for caching ports.

================  ======  =================  ====  ======================================
register          offset  field              type  meaning
================  ======  =================  ====  ======================================
PORT_STATUS       0x00    0 LINK_UP          RO    link is up
\                         1 IN_DOMAIN        RO    port is in the coherence domain
\                         2 LINK_REQ         RO    level of ``hn_cl_link_req``
\                         3 LINK_ACK         RO    level of ``cl_hn_link_ack``
\                         4 COH_REQ          RO    level of ``cl_hn_coh_req``
\                         5 COH_ACK          RO    level of ``hn_cl_coh_ack``
\                         10:8 COH_STATE     RO    0 DOWN, 1 OUT, 2 ENTERING, 3 IN,
                                                   4 EXITING
PORT_INFO         0x04    1:0 KIND           RO    1 caching with MESI reset table,
                                                   2 caching with MEI reset table, 3 I/O
POLICY            0x10    0 CAN_HOLD_S       RWT   port can hold S
\                         1 READ_NONALLOC    RWT   shared reads that cannot get S are
                                                   served without allocation
\                         2 SILENT_EVICT     RWT   port drops clean lines silently
\                         3 UNSHARED_UC      RWT   an unshared read may be granted UC
GRANT_MAP         0x14    4c+2 HOLDABLE      RWT   canonical state c can be held
\                         4c+1:4c STATE      RWT   native state for canonical state c
SNOOP_MAP         0x18    4c+1:4c SNOOP      RWT   native snoop for canonical snoop c
REQ_MAP0..3       0x20,   8k+4 VALID         RWT   native opcode 4n+k is mapped
                  0x24,
                  0x28,
                  0x2C
\                         8k+3:8k OP         RWT   canonical request for that opcode
PERR_INFO         0x40    0 VALID            W1C   a protocol error was recorded,
                                                   writing 1 also clears PERR_MSG and
                                                   PERR_COUNT
\                         7:4 KIND           RO    kind of the first error
PERR_MSG          0x44    7:0 TAG            RO    txn, home tag or AXI ID of the first
                                                   error's message
\                         11:8 OPCODE        RO    native opcode or message kind
\                         14:12 CHANNEL      RO    channel of the first error
PERR_COUNT        0x48    31:0 COUNT         RO    protocol errors since the record was
                                                   cleared, saturating
EXERR_INFO        0x50    0 VALID            W1C   an exit error was recorded,
                                                   writing 1 also clears COUNT and
                                                   EXERR_ADDR
\                         31:16 COUNT        RO    exit errors since the record was
                                                   cleared, saturating
EXERR_ADDR_LO     0x54    31:6 ADDR          RO    address bits 31:6 of the first line
EXERR_ADDR_HI     0x58    7:0 ADDR           RO    address bits 39:32 of the first line
CNT_REQ           0x80    31:0               RO    requests taken from the port, AR
                                                   and AW handshakes on an I/O port
CNT_RETRY         0x84    31:0               RO    retries sent to the port
================  ======  =================  ====  ======================================

In ``REQ_MAPn`` the entry for native opcode ``4n+k`` sits in byte ``k``. A
valid entry whose ``OP`` is above 11 is treated as unmapped. Canonical state,
snoop and request encodings are those of the caching-port protocol below.

Coherence states in ``COH_STATE``:

=========  ====================================================================
state      meaning
=========  ====================================================================
DOWN       the link is not up (reset, init, link handshake, or link cleanup)
OUT        link up, outside the domain, ``cl_hn_coh_req`` and ``hn_cl_coh_ack`` low
ENTERING   ``cl_hn_coh_req`` high, the port is being added to the domain
IN         in the domain, ``hn_cl_coh_ack`` high
EXITING    ``cl_hn_coh_req`` low, the port is masked out of the domain, the home
           waits before it lowers ``hn_cl_coh_ack``
=========  ====================================================================

``IN_DOMAIN`` is set in ENTERING and IN. A table write in the cycle in which
``cl_hn_coh_req`` rises is taken, and entry starts in the next cycle.

Protocol error kinds in ``PERR_INFO.KIND``:

====  =========  ===============================================================
kind  name       error
====  =========  ===============================================================
1     OPCODE     native request opcode not mapped by the table
2     DOMAIN     caching request from a port outside the domain
3     TAG        response or data beat that no tracker expects from this port
4     CREDIT     message sent on a channel that holds no credit
5     GRANT      grant of a state whose ``HOLDABLE`` bit is clear
6     ATOMIC     atomic with a size other than 4 or 8 bytes, a misaligned
                 address or an operation code above 8
7     RESEND     request with ``granted`` set and no credit grant held for it
8     SNOOPRSP   snoop response flags that contradict each other or the snoop
9     LINK       link acknowledge dropped while in the domain or with work
                 outstanding
10    COH        coherence handshake out of sequence
11    AXI        AXI burst on an I/O port that breaks the AXI rules
12    HELD       WRITE_FULL, WRITE_PARTIAL, ATOMIC, CLEAN_INVALID or
                 MAKE_INVALID from a port that the filter shows holding the line
====  =========  ===============================================================

``PERR_MSG.CHANNEL`` is 0 REQ, 1 RSP, 2 DAT, 3 link handshake, 4 coherence
handshake, 5 AXI read, 6 AXI write. ``OPCODE`` holds the canonical request of
a HELD or a RESEND error, the native opcode of another request error
(OPCODE, DOMAIN, ATOMIC, and CREDIT on REQ), the kind of a response or data
message, and 0 otherwise. ``TAG`` holds the ``txn`` of a request error
(OPCODE, DOMAIN, ATOMIC, RESEND, HELD, and CREDIT on REQ) and of a GRANT
error, the home tag of a response or data beat (TAG, SNOOPRSP, and CREDIT on
RSP or DAT), the AXI ID of an AXI error, and 0 for LINK and COH.

The port adapter reports its own errors from eight sources: a credit error on
each of REQ, RSP and DAT, a refused request (OPCODE, DOMAIN or ATOMIC), a
response of an unknown kind or tag, a data beat of an unknown tag, and a grant
of a state whose ``HOLDABLE`` bit is clear on RSP and on DAT. Each source keeps
one waiting error, and the sources report one error per cycle in turn, so an
error waits at most eight cycles. A second error of a source whose first one
is still waiting is dropped. It is neither recorded nor counted in
``PERR_COUNT``, so the count can be low while a port sends malformed messages
in bursts.

A slice reports five sources of protocol error apart: COMP_ACK tag errors,
snoop answers (TAG or SNOOPRSP), data beat tag errors, HELD errors and RESEND
errors. A slice finds at most one RESEND per cycle. Every error carries its
own message and counts once, so a port with errors from several sources in
one cycle counts each. Within one cycle the record takes the errors of the
port adapter first, then LINK and COH, then those of slice 0 in the order
above, then those of the next slices.

Reset values of the per-port registers are 0 except those below. ``PORT_INFO``
and the tables reset to the port's cluster type. In the large build ports 0
and 1 are MESI, ports 2 to 5 MEI and ports 6 and 7 I/O. In the small build
port 0 is MESI, ports 1 and 2 MEI and port 3 I/O. MEI ports 4 and 5 of the
large build and port 2 of the small build reset with ``READ_NONALLOC`` set.

=============  ===========  ===========  ======================
register       MESI         MEI          MEI, read_nonalloc set
=============  ===========  ===========  ======================
PORT_INFO      0x00000001   0x00000002   0x00000002
POLICY         0x00000009   0x00000008   0x0000000A
GRANT_MAP      0x00007654   0x00006504   0x00006504
SNOOP_MAP      0x00003210   0x00002010   0x00002010
REQ_MAP0       0x13121110   0x14121110   0x14121110
REQ_MAP1       0x17161514   0x18171615   0x18171615
REQ_MAP2       0x1B1A1918   0x001B1A19   0x001B1A19
REQ_MAP3       0x00000000   0x00000000   0x00000000
=============  ===========  ===========  ======================

I/O ports reset ``PORT_INFO`` to 0x00000003.

Per-slice registers
~~~~~~~~~~~~~~~~~~~

Offsets are from ``0x2000 + 0x100s``.

================  ======  =================  ====  ======================================
register          offset  field              type  meaning
================  ======  =================  ====  ======================================
SLICE_STATUS      0x00    0 INIT_DONE        RO    the slice has finished init
\                         15:8 BUSY          RO    bit 8+p: a tracker expects a message
                                                   from caching port p
CE_COUNT          0x10    31:0 COUNT         WC    corrected filter words (ways and
                                                   set-state words), saturating
UE_INFO           0x14    0 VALID            W1C   an uncorrectable error was recorded,
                                                   writing 1 clears the record
\                         1 OVERFLOW         RO    another one came while VALID was set,
                                                   or in the same operation
\                         2 SET_STATE        RO    the error was in the set-state word
\                         7:4 WAY            RO    way of an entry error
\                         25:16 SET          RO    set of the first error
MERR_INFO         0x20    0 VALID            W1C   a memory error was recorded, writing
                                                   1 clears the record
\                         1 OVERFLOW         RO    another one came while VALID was set,
                                                   or with the first in its cycle
\                         5:4 RESP           RO    AXI response of the first error
\                         2 WRITE            RO    the first error was on B, else on R
MERR_ADDR_LO      0x24    31:6 ADDR          RO    address bits 31:6 of its line
MERR_ADDR_HI      0x28    7:0 ADDR           RO    address bits 39:32 of its line
CNT_LOOKUP        0x40    31:0               RO    request lookups in the filter
CNT_HIT           0x44    31:0               RO    lookups that matched a valid way
CNT_SNOOP         0x48    31:0               RO    snoop rounds launched
CNT_RETRY         0x4C    31:0               RO    retries sent
CNT_MEM_READ      0x50    31:0               RO    AR handshakes
CNT_MEM_WRITE     0x54    31:0               RO    AW handshakes
================  ======  =================  ====  ======================================

A lookup is counted for every port request and every woken or replayed
request that reads the filter, so a request that sleeps once is counted twice.
Init, debug, lost-flag and sweep operations are not counted. A snoop round is
one multicast, whatever its number of targets. The records keep their first
error. ``OVERFLOW`` and the counts tell that more came. Each R beat with an
error response is one error, so a read with both beats in error sets
``OVERFLOW``.

Errors
------

A protocol error never stops the home. Its outcome for the other ports is the
one given here, while the port that broke the protocol may lose coherence for
the lines concerned. ERR refuses a request: it carries the request's ``txn``,
and the request is then finished for the port.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - error
     - outcome
     - record
   * - correctable error in a filter way or set-state word
     - corrected, and written back by the write of the same lookup
     - ``CE_COUNT``, CE
   * - uncorrectable error in a filter way
     - the way is invalidated and the set's lost flag set, the lookup goes on
       as lost if no other way matches
     - ``UE_INFO``, UE
   * - uncorrectable error in a set-state word
     - the lost flag is set and the pseudo-LRU bits reset
     - ``UE_INFO`` with ``SET_STATE``, UE
   * - error response on memory R
     - data delivered with ``err`` set (SLVERR at an I/O port)
     - ``MERR``, MERR
   * - error response on memory B
     - the flow completes as usual
     - ``MERR``, MERR. With an error on R in the same cycle the read is
       recorded and ``OVERFLOW`` set
   * - unmapped native opcode, or an inbound RSP kind other than 0 or 1
     - request refused with ERR, response dropped
     - PERR OPCODE
   * - caching request from outside the domain
     - ERR
     - PERR DOMAIN
   * - atomic with a size other than 2 or 3, an unaligned address or ``amo``
       above 8
     - ERR
     - PERR ATOMIC
   * - ``granted`` set without a credit grant
     - RETRY, as for a request that found no tracker
     - PERR RESEND
   * - response or data beat with a home tag that expects nothing from the port
     - dropped
     - PERR TAG
   * - message on a channel without a credit
     - dropped. A re-send with ``granted`` set dropped so uses up its credit
       grant, which returns to the pool of its slice (see Retry, credit
       grants and quality of service)
     - PERR CREDIT
   * - snoop response flags out of rule (``data`` without ``had_line``,
       ``dirty`` without ``data``, ``keep`` other than after SNP_CLEAN or after
       SNP_SHARED at a port that can hold S, ``data`` after SNP_INVALID)
     - ``data`` 1 always brings two beats, which are taken. ``dirty`` without
       ``data`` and ``keep`` out of rule are ignored. The beats of data after
       SNP_INVALID are taken and dropped, also when they arrive before the
       answer, until the tracker sends its next snoop. The beats are not TAG
       errors
     - PERR SNOOPRSP
   * - WRITE_FULL, WRITE_PARTIAL, ATOMIC, CLEAN_INVALID or MAKE_INVALID from a
       port in the domain that the filter shows holding the line, where the
       set is not lost and the port does not evict clean lines silently
     - served as for any other requester. The requester is not snooped, and
       the filter write removes it with the others
     - PERR HELD
   * - grant of a state whose holdable bit is clear
     - sent with the mapped native state
     - PERR GRANT
   * - link acknowledge dropped in the domain, while a slice counts the port
       busy, or while a request of the port is in the home without a tracker
     - forced completion as under the link handshake. The link stays down
       until no slice counts the port busy, so no response or data of the
       lost session reaches the port after it
     - PERR LINK, LINK
   * - coherence handshake out of sequence
     - ignored
     - PERR COH
   * - AXI burst that breaks the AXI rules
     - not performed, SLVERR
     - PERR AXI
   * - entry still naming a port after its exit
     - presence bit cleared, any data that port held is lost
     - ``EXERR``, EXERR
   * - APB access to an unmapped address, or a refused write
     - PSLVERR, write ignored
     - none

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - requests that meet
     - outcome
   * - two requests to one line, from any ports
     - served one at a time, in the order in which they reached the filter.
       Each one's lookup sees the previous one's filter write. Which arrives
       first is free
   * - a request of a cluster and a snoop to the same line at that cluster
     - the cluster answers from its present state. Its request is decided later
       by the home, on the entry as the snoop left it
   * - a write-back and a snoop that takes or invalidates its line
     - the write-back is cancelled and its data not written. It completes with
       COMP and the filter is not changed
   * - two upgrades to one line
     - the first gets a dataless GRANT, the second runs as a read unique and
       gets the line with the first one's data
   * - an upgrade and an invalidation by a write, a MEI read or a
       back-invalidation
     - as above, the upgrade gets data
   * - an evict and a snoop
     - the snoop is answered as I. The evict completes with COMP
   * - a request to a line being back-invalidated as a victim
     - waits until the victim's snoops are answered and its write is done
   * - a write-back in a lost set, before and after a read unique of the line
     - decided by ``cancel``, so neither the only dirty copy nor a newer value
       is lost
   * - two requests to different lines in one set
     - looked up one after the other. Each sees the previous one's write. The
       order is free
   * - an allocation in a set whose 16 ways are all in use
     - waits and looks up again after a request in that set finishes
   * - requests for the trackers of one slice
     - the reservation rule and the arbitration rules decide. Any order they
       allow is correct
   * - a credit grant and a link that goes down
     - the grant is cancelled and its reservation returns to the pool
   * - a credit grant and a re-send that the home answers without a slice
     - the re-send uses up the grant and its reservation returns to the pool
   * - the write data of a write unique or an atomic and the loss of its
       requester's link before the last beat has arrived
     - none of the write's bytes reach memory. Dirty snoop data under it is
       written alone, else nothing is written
   * - outbound messages of several slices to one port
     - order between slices is free. Each slice keeps order per channel
   * - an I/O write and any other access to the same line
     - each line request is performed whole. A read sees all or none of one
       line request's bytes
   * - two I/O writes to one line from one bridge
     - in AW order
   * - two I/O writes to one line from two bridges
     - one at a time, order free
   * - two same-ID I/O reads to one line
     - in request order
   * - two I/O reads to one line with different IDs
     - order free. Neither waits for the other
   * - read bursts of different IDs on one I/O port, whose data is in
     - their R beats interleave at line boundaries only. Which burst goes
       first is free
   * - an I/O line request held behind an earlier one of its line, and the
       other line requests of its bridge
     - the others go on. Their order against it is free
   * - two atomics to one line
     - one at a time, each sees the result of the one before
   * - an exit and snoops or requests of the port in flight
     - the acknowledge falls only when no slice counts the port busy
   * - a table write and a coherence entry in the same cycle
     - the write is taken and the entry starts in the next cycle
   * - a debug read or lost-flag clear and requests in the same set
     - taken in pipeline order, like requests. The order is free
   * - a ``QOS_RESERVE`` write and trackers already held
     - no tracker is taken back. The new values apply to the next decisions
