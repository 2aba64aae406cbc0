DMA engine and AXI manager (ri_dma)
===================================

The DMA engine moves 3-D tasks between external memory and the scratchpad
(``planes x rows x row_bytes``, strides on both sides, any byte alignment on both
sides) on two task ports: one load task (external to scratchpad) and one store task
(scratchpad to external) run at the same time, each with its own task control, row
walk and path. The AXI manager puts the engine's two load channels and store channel, the
command processor's descriptor fetch and its completion-record writes on one AXI4 port
(``WORD_BITS`` data, 40-bit address, INCR bursts, AXI5 poison one bit per 64 data bits).
``rtl/dma/dma.f`` lists the unit's files:

==================== ==============================================================
module               function
==================== ==============================================================
ri_dma_pkg           unit types: row descriptor, realigner job, burst, read tracker
ri_dma_top           unit boundary, idle, parity vectors, instances
ri_dma_task_ctl      task control of one port: task register, row walk, result
ri_dma_rowgen        3-D address walk, one row descriptor per cycle
ri_dma_burst_split   row to INCR bursts (at most 16 beats, no 4 KiB crossing)
ri_dma_ld_path       load: channel assignment, reorder buffer, realigner, writes
ri_dma_jobq          parity-protected job FIFO with a registered head (IDs 24, 25)
ri_req_reg           scratchpad request output register with a next-request register
ri_dma_rob           shared read reorder buffer with per-channel trackers
ri_dma_realign       byte realigner with strobes and per-byte poison
ri_dma_st_path       store: scratchpad reads, realigner, W buffer, AW commit, B
ri_dma_axi_rd        AR arbitration, read counters, R capture, injection, routing
ri_dma_axi_wr        AW arbitration, write counters, W ordering, B routing
ri_dma_creq          client request FIFOs (fetch AR, record AW and W), parity ID 31
ri_dma_inj           INJ_FIFO injection of IDs 21 to 28 and 31 to 33
ri_dma_ras           error side: watchdogs, report queue and result routing
ri_dma_wdog          per-burst response age watchdogs (parity ID 33), abort drain timer
ri_dma_err           error report queue: fourteen pending slots, one report per cycle
ri_dma_route         per-port first-error routing into the task results
==================== ==============================================================

It uses the common cells ``ri_fifo``, ``ri_reg_slice``, ``ri_ram_1r1w``, ``ri_rr_arb``
and ``ri_popcount``. ``NBY = WORD_BITS/8`` is the beat size in bytes (32 or 8).

Task interface
--------------

Two task ports take ``dma_task_t``: the load port (``i_ld_task_valid``,
``o_ld_task_ready``, ``i_ld_task``; ``dir = 0``) and the store port (``i_st_task_*``;
``dir = 1``). A task's ``dir`` matches its port (an assertion checks it). Each port
holds one task at a time, and the two ports are independent: a load and a store may be
accepted in the same cycle, run together and end in the same cycle. The engine orders
nothing between the two ports: a load and a store that run together must not touch the
same scratchpad or external bytes (band streaming keeps them in different buffers;
dataflow chapter, Band streaming).

A port's ready is high when that port has no active task and ``i_abort`` was low in
the previous cycle: ``o_ld_task_ready`` and ``o_st_task_ready`` are functions of
registers only (no path from ``i_abort`` or from the other port). The command processor
never offers a task in a cycle it holds ``i_abort`` (both come from its state register;
an assertion checks it), so no task is accepted during an abort.

Each port has its done pulse and result: ``o_ld_done`` with ``o_ld_result``,
``o_st_done`` with ``o_st_result``. A done pulses exactly once per accepted task of its
port, with its result valid in the same cycle:

* load: after every byte has been accepted by the scratchpad write port;
* store: after every burst's B response has returned;
* aborted task: after the drain (see Abort).

A result carries the first error of its own task only, and counts that task's lanes
only. ``err_cls`` and ``err_addr``: for a load, a read SLVERR/DECERR (``ERR_RD_BUS``,
address of the beat) before RPOISON (``ERR_RPOISON``) when both are on one beat, a
watchdog timeout on ``LOAD0`` or ``LOAD1`` (``ERR_TIMEOUT``), then the parity of the
load path's storage (``ERR_FIFO_CTRL``: read tracker, ID 21, or realigner job, ID 25;
before ``ERR_FIFO_DATA``: reorder-buffer beat, ID 21); for a store, a B SLVERR/DECERR
(``ERR_WR_BUS``, address of the burst), a watchdog timeout on ``STORE``, then a B tracker
parity error (``ERR_CTRL_PAR``, ID 27), then the parity of the store path's storage
(``ERR_FIFO_CTRL``: W-buffer strobes, ID 22, row job, ID 24, or realigner job, ID 25;
before ``ERR_FIFO_DATA``: W-buffer lane, ID 22, or response-FIFO lane, ID 26). A W-order
parity error (ID 28) enters neither result: its entry may name either write source; nor
do the errors of the client request FIFOs, the completion B buffer and the watchdog's
issue times (IDs 31 to 33), storage shared with the command processor's clients or with
every burst. ``poison_count`` counts poisoned 64-bit lanes written: lanes with the poison
bit set at scratchpad write handshakes (load) or at W handshakes (store).

Task control
------------

``ri_dma_task_ctl`` is instantiated once per port. On acceptance the task is
registered and the port's row walk loads the task's start addresses from the task port
in the same cycle (the registered task's start addresses are not read again); the walk
offers its first row in the next cycle (``start``). The task ends
(``finish``) when its row walk has no row left and its path is empty (load: burst
splitter, job FIFO, channel requests, read trackers, reorder buffer, realigner and
write slice; store: read rows, scratchpad reads in flight, responses, realigner, W
buffer, burst splitter and every B response), or, while ``i_abort`` is high, when its
path has nothing outstanding (Abort). ``finish`` flushes the port's path and clears
its active bit; the done pulse and the result follow in the next cycle. The result
register is cleared at acceptance and, while the task is active, takes the first error
offered by its path and adds its path's poisoned lanes each cycle.

The load path uses the AR and R channels, the reorder buffer and the scratchpad write
port; the store path uses the scratchpad read port, the W buffer and the AW, W and B
channels. The two paths share no datapath resource, so a load and a store running
together each keep the rate they have alone. They share the AXI manager's arbitration
only with the command processor's clients, the watchdog, the error report queue (one
report per cycle) and the FIFO-injection cell.

Row walk and burst splitting
----------------------------

``ri_dma_rowgen`` holds plane and row counters and the start addresses of the current
plane and row on both sides; each accepted row advances by the row stride or, after the
last row of a plane, by the plane stride (one 40-bit and one 20-bit add per row;
addresses wrap modulo their width). A row descriptor carries both start addresses, the
length, the external beats ``ceil((ext_addr mod NBY + row_bytes)/NBY)``, the scratchpad
words (the same with the scratchpad address) and a last-row flag. The load port's row
walk feeds the load path, the store port's the store path.

``ri_dma_burst_split`` cuts the external beats of a row into bursts of
``min(16, beats left, beats to the next 4 KiB boundary)``. The first burst of a row is
cut straight from the incoming row, the rest from a remainder register, and each burst
is registered, so single-burst rows stream at one per cycle. Every burst starts on a
beat boundary; partial first and last beats are handled by strobes (store) or by the
realigner ignoring the extra bytes (load).

Load path
---------

Each row is accepted only when the realigner job FIFO (``max(4, AXI_MAX_RD)`` rows: 32
Vision-inference, 4 Sensor-hub, plus its head register, below) has room; its bursts then
flow from the splitter. A
burst is assigned to load channel ``LOAD0`` or ``LOAD1`` alternately, starting with
``LOAD0`` at every task: the channel select is cleared at reset and by the flush at the
end of each task (aborted or not) and toggles with every burst that enters a channel
request register, so burst ``n`` of a task (counted from 0 in row order, and within a row
in burst order) goes to ``LOAD0`` when ``n`` is even and to ``LOAD1`` when it is odd. The
band loads of a band-streaming command are tasks of their own, each starting with
``LOAD0``. This fixes the ID that a load's data-error report names in ``info[7:4]`` (the
ID of the burst whose beat carried the error) and the ID whose watchdog reports a withheld
burst. A beat is a load beat of its burst whatever bytes of it the row uses: SLVERR or
DECERR, or RPOISON on any of its lanes, is reported with the beat's address and the
burst's ID even when the poisoned lane holds none of the row's bytes (only the row's bytes
take the poison). Where one row ends and the next begins inside one beat, both rows'
bursts read that beat, so a fault on it is reported under both bursts' IDs, in either
order. Before it enters
the channel's AR request register it reserves ``len+1`` beats of the reorder buffer: the
slots are allocated circularly at the buffer's tail, in burst order, which is the row
byte order. When the manager grants the AR, the burst's ``{address, len, first slot}``
enters the tracker FIFO of its channel.

Reorder buffer (``ri_dma_rob``). ``ROB_BEATS`` entries (256 / 64) of
``{poison[NSUB], data}`` in a 1R1W RAM, a valid bit per slot, a free-slot counter and
head and tail pointers. An R beat of channel ``c`` lands in slot
``tracker[c].slot + beat index``, because AXI returns the bursts of one ID in order;
data of the two IDs may arrive interleaved and out of order with respect to each other.
A SLVERR/DECERR beat is stored with all its lanes poisoned, an RPOISON beat with its
poisoned lanes; the data lands either way. The head reads its slot as soon as the slot is
valid and the four-entry output FIFO has room for the data (counting the read in
flight), frees the slot and advances; the RAM output goes straight into the FIFO
register. Latency: a beat captured in cycle ``t`` is in the output FIFO at ``t+2``.
The tracker FIFOs hold the per-channel limit plus one entry, because the manager frees
an outstanding slot at the last R handshake, one cycle before the captured beat pops the
tracker.

Realigner (``ri_dma_realign``). Per row job it consumes the row's source beats in order
and emits the row's destination words. Destination word ``j`` byte ``b`` is row byte
``j*NBY + b - dst_off``; it is byte ``b + r`` of the pair {current source beat, previous
source beat}, ``r = (src_off - dst_off) mod NBY``. When ``src_off >= dst_off`` the first
source beat only fills the previous-beat register; when the destination has one word
more than the source has beats, one extra cycle emits the last word from the previous
beat alone. The first word is strobed from ``dst_off``, the last up to
``(dst_off + row_bytes - 1) mod NBY``. Poison is expanded to one bit per byte and shifted
with the data, so a destination lane is poisoned exactly when one of its strobed bytes
came from a poisoned source lane. It is one combinational stage (a two-word byte
shifter, 5 mux levels at 32-byte beats); the scratchpad request registers follow it.

Job FIFOs (``ri_dma_jobq``). The realigner jobs of both paths and the store path's read
rows each pass through a flip-flop FIFO and then a head register (a register slice at
the FIFO's read side): the consumer sees the job from a register, the entry's parity is
checked as it moves from the FIFO into the head register (FIFO parity, below), and a
failing entry stays in the head register without being offered. The head register
reloads in the cycle its job leaves, so consecutive jobs follow without a gap; it adds
one cycle from the push of a job to its first use.

Scratchpad writes leave the request registers (Scratchpad requester ports, below) as
``o_spm_wr_*``: word address, data, byte strobes (partial sub-words are completed by the
scratchpad's read-modify-write) and per-sub-word poison, held until ``i_spm_wr_ready``.
Consecutive rows that share a scratchpad word write it twice, each with its own strobes.

Store path
----------

Each row goes to three places at once: the row job FIFO of the scratchpad read
sequencer (4 rows of ``{first word, words}``), the realigner job FIFO (4 rows) and the
burst splitter; both FIFOs have a head register (Job FIFOs, above). The read sequencer
makes one read request per cycle into the request registers (``o_spm_rd_*``, held until
``i_spm_rd_ready``) when the next-request register is free and the response FIFO
(``SPM_RD_LAT + 3`` = 6 entries) has room for it, counting every request not yet answered
(in the request registers or in the scratchpad); the scratchpad answers ``SPM_RD_LAT``
cycles after acceptance without backpressure, so a response always has a place. A
response FIFO entry moves into a head register (a register slice) in front of the
realigner, where its parity is checked; the slot it leaves is counted free from the next
cycle. A read thus holds its slot from the cycle after its request to the cycle after
its response leaves the FIFO, ``SPM_RD_LAT + 2`` cycles when the scratchpad accepts it
at once and the realigner takes every response, so six slots keep one read per cycle. The realigner turns
scratchpad alignment into external alignment and pushes beats with strobes and lane
poison into the 32-beat W buffer.

A store AW is requested only when all beats of its burst are in the W buffer and not yet
claimed by an earlier AW (counter ``uncommitted``). Hence W beats never wait for the
scratchpad once an AW is out, and an abort never leaves an issued burst without data.
With 32 beats of buffer the realigner fills one burst while the previous one is sent.
B responses pop a tracker of burst addresses (``AXI_MAX_WR + 1`` entries, for the same
one-cycle reason as the read trackers); SLVERR/DECERR is reported with the burst address.

Store latency: a row accepted in cycle ``t`` is in the row job head register at ``t+2``,
its first read request is offered at ``t+3`` and, accepted at once, answered at
``t+3+SPM_RD_LAT``; the response is in the response head register two cycles later and
its realigned beat in the W buffer one cycle after that. The two head registers add two
cycles to a store task's first W beat against a path without them; the stream rate is
unchanged (one beat per cycle).

Scratchpad requester ports
--------------------------

Both requester ports of the engine (``SPM_P_DMA_RD``, store reads, and
``SPM_P_DMA_WR``, load writes) are driven straight from flip-flops: valid, word address
and, for writes, data, strobes and poison are the outputs of the port's output register
(``ri_req_reg``), with no logic between the register and the port (the write enable
of both ports is a constant at the top level). Behind the output register is a
next-request register. The producer (the read sequencer; the load realigner) may offer
a request whenever the next-request register is empty, a condition read from a register,
so no path runs from ``i_spm_rd_ready`` or ``i_spm_wr_ready`` into the sequencer, the
realigner, the reorder buffer or any counter: the ready only enables the two registers
and selects what the output register loads (the next-request register when it holds a
request, else the producer's new one).

Latency: a request made while the output register is empty or being accepted is offered
in the next cycle, as through a plain register slice, so the request latency of both
ports is the same as without the next-request register. A request made while the output
waits goes into the next-request register and is offered in the cycle after the waiting
one is accepted, so a stream keeps one request per cycle through backpressure with no
gap; the producer is held for one cycle after the next-request register fills. Under
``i_abort`` the write port's next-request register is emptied (the word is dropped with
the other realigned words) and only the output register's word is still offered; the
read port's registered requests are still offered (their response slots are reserved)
and their responses dropped.

AXI manager
-----------

Read half (``ri_dma_axi_rd``). Requesters: fetch (``AXI_ID_FETCH``, from its 2-entry
request FIFO), load channel 0
(``AXI_ID_LOAD0``), load channel 1 (``AXI_ID_LOAD1``). A request is eligible when its ID
count is below its limit (``AXI_MAX_RD/2`` each: 16/16/16 Vision-inference, 2/2/2
Sensor-hub), the total is below ``AXI_MAX_RD`` and, for the fetch, the whole burst fits
in the unreserved part of the 16-beat fetch return buffer. A round-robin arbiter picks
one eligible request per cycle into the AR output register (ARVALID held with a stable
payload until ARREADY). ARSIZE is the full beat, ARBURST INCR, ARCACHE ``0011``, ARPROT
``000``. The counters increment at the grant and decrement at the RLAST handshake of the
ID.

``RREADY`` is constant high: every read has reserved its space before its AR (reorder
buffer slots, fetch buffer credit), so R never stalls because a client is slow. Each R
beat is captured in a register, where the read-data error injection applies, and routed
by RID: fetch beats into the fetch buffer (returned in order, with their resp and poison;
``i_fetch_r_ready`` may backpressure, the credit returns per popped beat), load beats to
the reorder buffer.

Write half (``ri_dma_axi_wr``). Requesters: completion writes (``AXI_ID_CPL``) and the
store channel (``AXI_ID_STORE``), each limited to ``AXI_MAX_WR`` and together to
``AXI_MAX_WR``. Each AW grant pushes ``{source, LEN}`` into a W-order FIFO; the W output
register takes beats only from the source at the head of that FIFO and generates WLAST
from LEN (the completion client's ``w_last`` is checked against it), so W data follows
AW order strictly. B is routed by BID: store responses are always taken; a completion
response waits in a one-entry buffer for ``i_cpl_b_ready``, with BREADY low while that
buffer is full.

Watchdog, errors and injection
------------------------------

``ri_dma_wdog`` bounds the age of every outstanding burst. A free-running 32-bit cycle
count is pushed into a per-ID FIFO of issue times at each AR or AW grant (the cycle the
outstanding counter increments; depth ``AXI_MAX_RD/2`` per read ID, ``AXI_MAX_WR`` per
write ID: 16 / 2 and 16 / 2) and popped at the burst's completion (last R beat or B).
AXI returns the bursts of one ID in order, so the FIFO head is the oldest burst; its age
(count minus issue time, modulo 2^32, exact below 2^32 cycles) is compared with
``i_csr.wdog_rd_limit`` (reads) or ``wdog_wr_limit`` (writes) and the result is
registered (one subtraction and one compare, one stage; a one-bit register per ID
instead of the 32-bit age), zero meaning off (tested in the next cycle). When the age reaches the limit the ID reports ``ERR_TIMEOUT`` once; at the
completion of that burst the next one becomes the oldest and reports in turn if it is
over the limit. The report carries the address of the oldest outstanding burst for the
load and store IDs (zero for the client IDs) and ``info = {write, AXI ID, 0000}``. It
leaves the watchdog 2 cycles after the age reached the limit (compare register, report
queue), one more through the error output register. Each issue time carries one
even-parity bit (FIFO ID 33), checked while its burst is the oldest of its ID: a failing
head is never compared (its burst gets no TIMEOUT) and is reported once; the burst's
completion pops it as usual and the next one is checked in turn.

``o_err`` carries one ``err_evt_t`` per cycle from fourteen sources, each with a one-entry
pending register: read data errors of the load IDs (``SRC_DMA``, ``ERR_RD_BUS`` or
``ERR_RPOISON``, beat address, ``info[7:4]`` ID, ``info[1:0]`` RRESP), store write
errors (``SRC_DMA``, ``ERR_WR_BUS``, burst address), timeouts (``SRC_AXI``) and the
parity errors of the unit's storage IDs 21 to 28 and 31 to 33, one source per ID (below).
``ri_dma_err`` sends the pending report of the highest rank each cycle: timeouts, then
FIFO parity (ID 21 first, ID 33 last), store write errors, load data errors, so
command-class and fatal reports are never starved by a stream of data errors. A report
that arrives while its source's pending register is still full (and not leaving) is
dropped; the task result and the first-error log already hold an earlier error of that
kind, and ``o_err_lost`` pulses one cycle later (it sets ``ERR_FIRST0.LOST``, register
chapter). Response errors on the fetch and completion IDs are returned to those clients
in ``o_fetch_r_resp`` and ``o_cpl_b_resp`` and reported by the command processor.
A pending register holds only what its source varies: a FIFO parity source its
control-field bit (class, source, FIFO ID and zero address are rebuilt when it is sent),
the timeout source the address, ID and direction, the store source the address and
BRESP, the load source the class, address, RRESP and channel; the report sent is the same
``err_evt_t`` as if the whole record were stored.

FIFO parity. The unit's storage IDs 21 to 28 and 31 to 33 (errors chapter, Internal FIFO
parity)
carry even parity, computed at the write and checked when the entry is read; each
failing entry is reported once. What a failing entry does:

* 21, load: reorder-buffer beats (RAM and output FIFO) with one bit per 64-bit lane
  over ``{poison, data}``, checked at the output FIFO head as the beat leaves for the
  realigner (a failing lane leaves poisoned, ``ERR_FIFO_DATA``); the read trackers with
  one bit per entry, checked when a beat lands (the beat is not written into the
  buffer; ``ERR_FIFO_CTRL`` once per burst, at its first beat).
* 22, store W buffer: one bit per lane over ``{poison, data}`` (the lane leaves on
  WPOISON, ``ERR_FIFO_DATA``) and one over the strobes (the beat leaves with no strobe
  set, ``ERR_FIFO_CTRL``), checked at the W handshake.
* 23, descriptor-fetch return buffer: one bit per lane over ``{poison, data}`` (the
  lane reaches the fetch poisoned, ``ERR_FIFO_DATA``) and one over ``{last, resp}``
  (the beat leaves as SLVERR, ``ERR_CTRL_PAR``, fatal), checked when the fetch pops the
  beat.
* 24, row job FIFO: the store path's read-row FIFO (``{first word, words}`` of each row)
  with one bit per entry, checked as the entry moves into its head register. A failing
  row is held in the head register and never given to the read sequencer: no scratchpad
  read of it is made, so none of its beats reaches the W buffer and none of its bursts
  gets an AW (their data is never complete). ``ERR_FIFO_CTRL``; the task cannot end on
  its own and ends through the abort that the report starts (command processor chapter):
  the drain takes every outstanding read response and B response of the task as usual,
  and the flush at its end removes the entry.
* 25, realigner job FIFOs of both paths, one bit per entry, checked likewise. A failing
  job is held and never given to the realigner: on the load path the row's beats stay
  in the reorder buffer (new bursts stop once its slots are reserved), on the store path
  in the response FIFO (new reads stop once it is full); ``ERR_FIFO_CTRL``, and the task
  ends through the abort as for ID 24, its outstanding responses drained and dropped.
* 26, store scratchpad response FIFO: one bit per 64-bit lane over ``{poison, data}``,
  computed from the response as it is written, checked as the beat moves into the
  response head register: a failing lane enters the realigner poisoned, so every
  external lane that takes one of its bytes leaves on WPOISON (and counts in
  ``poison_count``); ``ERR_FIFO_DATA``, the task continues.
* 27, store B tracker: one bit per entry (the burst address), checked when a B response
  pops the entry. The response is used as usual (counters, watchdog, drain); a WR_BUS
  report of the same response carries address 0, not the untrusted entry; the store
  result takes ``ERR_CTRL_PAR``. ``ERR_CTRL_PAR`` (fatal): the command processor holds
  ``i_abort`` from then until reset, so the engine issues no further burst, and it keeps
  taking every response.
* 28, W-order FIFO of the AXI manager: one bit per entry (``{source, LEN}``), checked
  while the entry is at the head, before the first W beat of its burst is taken. A
  failing entry is never popped: no further W beat leaves for either source (a beat
  already in the W output register still completes its handshake), since its source and
  length are not trusted. ``ERR_CTRL_PAR`` (fatal), reported once; it enters no task
  result. RREADY stays high and B responses are still taken; bursts whose W beats never
  leave get no B response, so a store task in flight, ``o_idle`` and a completion-record
  write whose AW was granted do not finish until reset (the drain timer raises
  ``o_hung`` past a non-zero ``DRAIN_LIMIT``).
* 31, client request FIFOs (``ri_dma_creq``: the descriptor fetch's AR requests, the
  completion writer's AW requests and W beats, 2 entries each): one bit per entry,
  checked while the entry is at its FIFO's head. A failing head is never offered to the
  manager and never popped, so no AR, AW or W carries an untrusted address, length or
  last flag; ``ERR_CTRL_PAR`` (fatal), reported once per FIFO. A held fetch request
  leaves its descriptor unread; a held record AW leaves the record and every later one
  unwritten; a held record W beat also stops W for the store (the W-order FIFO's head is
  the record's burst), as for ID 28.
* 32, completion B buffer (one entry, in ``ri_dma_axi_wr``): one bit over BRESP, checked
  at the client's handshake. A failing response reaches the command processor as
  SLVERR (it is not trusted to be OKAY) and ``ERR_CTRL_PAR`` (fatal) is reported in the
  same cycle; BREADY and the counters behave as usual.
* 33, watchdog issue-time FIFOs (``ri_dma_wdog``, all five IDs): one bit per entry,
  checked while the entry is the oldest of its ID. A failing issue time is never
  compared with the limit, so its burst gets no TIMEOUT; its completion pops it as usual;
  ``ERR_CTRL_PAR`` (fatal), reported once per entry.

Errors of IDs 21, 22, 24, 25 and 26 found while ``i_abort`` is high (entries dropped by
the drain) are not reported; IDs 23, 27, 28 and 31 to 33 are reported at any time, since
their storage outlives the command. The reports use the pending slots of IDs 21 to 28
and 31 to 33 (a control error outranks a data error of the same ID in one cycle; the two
paths' ID 25 errors of one cycle make one report, and so do the FIFOs of one ID 31 or 33
in one cycle): source DMA, address 0, ``info = {23'b0, control, 2'b0, FIFO ID[5:0]}``,
class ``ERR_FIFO_DATA``, ``ERR_FIFO_CTRL`` or, for the control fields of IDs 23, 27, 28
and 31 to 33, ``ERR_CTRL_PAR``. Load and store parity errors also enter the task result
(Task interface). ``ri_dma_inj`` applies INJ_FIFO through two ``ri_fifo_inj`` cells (IDs
21 to 28, ``FID_DMA_LOAD`` first; IDs 31 to 33, ``FID_DMA_CREQ`` first):
``inj_mask[5:0]`` selects the ID, ``inj_mask[6]`` the field, and storage with one field
(IDs 24 to 28, 31 to 33) takes either value on it. Data injections flip the lane 0
parity of the next reorder-buffer landing (21), W buffer push (22), fetch buffer push
(23) or response FIFO push (26); control injections the parity of the next tracker push
(21, the AR grant of either load channel), W buffer push (22), fetch buffer push (23),
read-row push (24), realigner job push (25; the load path's when both paths push in one
cycle), B tracker push (27, a store AW grant), W-order push (28, any AW grant), client
request push (31; the fetch AR FIFO's, then the record AW FIFO's, when several push in
one cycle), completion B buffer write (32) or issue-time push (33, any AR or AW grant;
the lowest watchdog index, fetch first, when several are granted in one cycle). The
single-shot pulses of both cells are ORed into ``o_inj_done`` with the read-data
injection's (the targets exclude each other).

Error injection: while ``i_csr.inj_arm`` is set with ``inj_target == INJ_RDATA``, the
next R beat of any ID (every beat with ``inj_every``) has ``inj_mask`` XORed into data
bits ``[63:0]`` at the capture register. A single-shot injection pulses ``o_inj_done``
once and is not repeated until ``inj_arm`` has been cleared and set again.

Abort
-----

``i_abort`` is a level held by the command processor until ``o_idle``; it drains both
ports at once. While it is high:

* no task is accepted on either port, both row walks stop, no burst enters a channel
  request register, pending load AR requests are withdrawn before they are granted, no
  scratchpad read and no store AW is requested; a request already granted into the AR
  or AW output register stays valid until accepted, as AXI requires, and scratchpad
  reads already in the read port's output or next-request register are still offered;
* outstanding read beats still land in the reorder buffer and are dropped; W beats of
  granted store bursts are still sent (their data is already buffered) and their B
  responses are taken; realigned words are dropped, and so is a word in the write
  port's next-request register; a word already in the port's output register stays
  until accepted;
* each active task ends on its own when no burst of its path is outstanding (load: both
  trackers empty, no request pending and no scratchpad write offered; store: no
  scratchpad read registered or in flight, no granted W beat left and no B
  outstanding): its path is
  flushed and its done pulses with its result. A port whose task is done, or that had
  none, waits for the other.

``o_idle`` is high when neither port has an active task and no load or store burst is
outstanding (fetch and completion traffic is the command processor's own). While
``i_abort`` is high and ``o_idle`` low, a counter runs; past a non-zero
``i_csr.drain_limit`` the level ``o_hung`` rises and stays until reset. Late responses
of aborted reads are accepted and dropped.

Latency after a failed command (command-processor chapter): ``o_idle`` rises 3 cycles
after the handshake of the last outstanding response (the R capture register, the
tracker pop and ``finish``); a load task offered when its port is ready (the cycle
after the abort falls) has ARVALID 4 cycles after the offer (row walk, burst splitter,
channel request and AR output registers). Both were measured by the
unit test ``dma_latency_*`` (below), with a load alone and with a load and a store
aborted together.

Throughput
----------

A 16-beat read takes about ``200 + 16`` cycles from AR to its last beat against a
200-cycle memory latency, plus two cycles into the output FIFO; streaming one beat per
cycle needs ``~216/16 = 13.5`` bursts in flight. The reorder buffer holds 16 bursts of 16
beats (256 beats) and the two load IDs together may have ``AXI_MAX_RD = 32`` reads
outstanding, so the reservation releases slots as fast as they drain and the R channel
stays busy. The realigner consumes one beat per cycle (one extra cycle per row when the
destination needs one word more), so the scratchpad write side keeps up at one word per
cycle while the scratchpad accepts one per cycle. Stores stream one beat per cycle with
16 outstanding writes. A load and a store running together each keep their channel at
that rate, since their paths share no datapath resource: target at Vision-inference,
R and W each busy at least 85% of the cycles in which both stream (the requirement's
read figure applied to each channel). Sensor-hub's limits (4 reads, 2 writes, 64-beat
buffer) bound its streaming rate at about ``4*16/216`` of the R channel by
specification.

Measured in a private smoke test (AXI memory with a fixed 200-cycle latency, no
backpressure, 16 rows of 64 beats): Vision-inference loads keep the R channel busy
94-96% of the cycles after the first latency, 88-92% with unaligned addresses on both
sides and a latency spread of 150-250 cycles per burst (bursts of the two IDs return out
of order); stores keep W busy about 91% (excluding the first read latency and the last B
latency); Sensor-hub loads 33-34%, its outstanding-read limit.
The unit testbench is written separately from the specification; these figures are not a
substitute for it.

Unit boundary
-------------

No combinational path runs from an input of ``ri_dma_top`` to an output (checked with
Yosys: for every output, the combinational input cone after ``proc; flatten`` contains
no input port). The command processor's AR, AW and W requests enter 2-entry FIFOs
whose ready outputs are registers (one cycle of latency, full throughput), and
``o_ld_task_ready`` and ``o_st_task_ready`` are registered as above. The AXI ready
inputs reach only registers. The scratchpad ready inputs reach only the enables and
selects of the request registers and, for the load's poison count, one AND gate into a
register (Scratchpad requester ports).

Assertions
----------

Every AXI output channel and every internal request is checked for stability (valid
held until ready with a stable payload); outstanding counters never exceed the per-ID
and total limits and never underflow (no response for an ID with nothing outstanding);
the total equals the sum of the ID counters; reorder-buffer reservations never exceed the
free slots, a landing beat always has a tracker entry and a free slot, and RLAST agrees
with the tracked LEN; the completion client's WLAST agrees with its AWLEN; no issued or
generated burst crosses a 4 KiB boundary; FIFO pushes happen only with room; the store
commits W beats only of granted bursts; a scratchpad read returns after exactly
``SPM_RD_LAT`` cycles; each port's done is a single-cycle pulse, a port accepts only
with no task of its own, a task's ``dir`` matches its port and its registered task is
stable while active; ``i_abort`` falls only after ``o_idle``; no task is offered while
``i_abort`` is high; a path with no active task offers no scratchpad access and no
AXI request. Watchdog: an issue-time
FIFO push always has room, a completion pops a non-empty FIFO, the FIFO holds a burst
exactly while the ID's counter is non-zero, and only an ID with a burst outstanding
reports; a failing issue time never fires a TIMEOUT. Injection: at most one FIFO is hit
per cycle (and only one of the two injection cells) and a single shot is applied once.
The error queue sends from one slot per cycle. Parity: a job FIFO's held failing entry
is never offered and stays until the flush; each storage reports only what was read
(a failing B tracker entry only with a B response, a failing W-order head never takes a
W beat, a failing client request head is never popped); the request registers hold their output stable until ready and never accept
while the next-request register is full.

The age watchdog and the reorder-buffer parity were run in throw-away harnesses (not
kept): a second burst of one ID issued 30 cycles after the first, the first completing
after 60, reports its TIMEOUT 100 + 3 cycles after its own issue (limit 100), not 100
after the first one's completion; a write burst that never completes reports once; a
data-field injection poisons lane 0 of the beat and reports once, a tracker injection
keeps the burst's beats out of the buffer and reports once. The unit test
``dma_conc_timeout_*`` drives read and write TIMEOUTs and ``dma_parity_*`` and
``dma_parity_fatal_*`` every FIFO injection of the unit but ID 23 (below).

Verification
------------

The unit testbench (``dv/unit/dma``, top ``ri_tb_dma``) drives both task ports
independently (and, in ``parity_fatal`` only, the descriptor-fetch AR client and the
completion record client) around an AXI responder (random latency, reordering and interleaving
across IDs, R gaps, random AR/AW/W ready, random B latency and order, error responses
and RPOISON drawn from a hash of the address) and a scratchpad model (random ready,
fixed read latency). Expected values come from the bench's own memory models: every
written byte against its source, every written lane's poison against the OR of its
source bytes' poison, each task's result class and poison count, one done pulse per
task on its own port, the AXI rules (INCR, at most 16 beats, no 4 KiB crossing, stable
payloads, WLAST, outstanding limits). Tasks that run together use disjoint halves of
the scratchpad and disjoint external regions. Tests, each in both configurations:

================= =====================================================================
test              content
================= =====================================================================
load, store,      one task at a time: random 3-D loads, stores and both alternating
mixed             (random sizes, alignments, strides, 4 KiB crossings, backpressure)
poison            RPOISON lanes, SLVERR/DECERR beats, poisoned store sources, B SLVERR
perf              16-beat loads against a fixed 200-cycle latency; fails below 85% R
                  busy at Vision-inference (Sensor-hub reported only)
conc              random loads and stores on the two ports at the same time, with
                  reordering and backpressure; both ports must have been active together
conc_rderr        read errors and RPOISON on the loads while clean stores run: each
                  store ERR_NONE, no poisoned store lane
conc_wrerr        B SLVERR on the stores while clean loads run: each load ERR_NONE
conc_poison       poisoned loads and poisoned stores together: per-port poison counts
conc_timeout      late read bursts (then late write bursts) past the watchdog limit:
                  TIMEOUT only in the result of the task that had the late burst
conc_abort        an abort with a long load and a long store in flight (10 times): at
                  most one AR and one AW handshake after the abort, both done pulses,
                  nothing outstanding at ``o_idle``; then clean tasks on both ports
conc_done         the two done pulses steered into one cycle (three times)
conc_perf         a long load and a long store together, 200-cycle read latency: R and
                  W each at least 85% busy while both stream (Vision-inference)
latency           after an abort: ``o_idle`` at most 3 cycles after the last response,
                  ARVALID of the next load at most 6 cycles after its offer
parity            single-shot INJ_FIFO injections, each armed with nothing in flight
                  and checked against FIFO parity above: one report (source, address
                  0, ``info``, class), one ``o_inj_done``, the task's result class and
                  the outcome: 21 data (the scratchpad lanes fed by lane 0 of the first
                  beat written poisoned), 21 control (no scratchpad write, abort), 22
                  data (lane 0 of the first W beat on WPOISON), 22 control (first W
                  beat without strobes, abort), 24 (no scratchpad read and no AW of the
                  held row, abort), 25 load (no scratchpad write), 25 store (no AW),
                  26 (the W lanes fed by lane 0 of the first response on WPOISON), the
                  one-field IDs with both values of ``inj_mask[5]``; twice, then clean
                  tasks on both ports; the bench plays the command processor (abort 3
                  cycles after a FIFO_CTRL report, held until ``o_idle``)
parity_fatal      27: the store takes every B response, ends with ``ERR_CTRL_PAR`` and
                  the engine goes idle under the held abort; 28 with a long load beside
                  the store: no W beat leaves, the load still drains every R beat and
                  pulses done, the store does not end, ``o_idle`` stays low and
                  ``o_hung`` rises past ``DRAIN_LIMIT``; a clean completion record
                  write through the bench's client (B OKAY); 31 on the fetch AR FIFO
                  (no AR leaves, the FIFO keeps room for a second request), on the
                  record AW FIFO (no AW leaves) and on the record W FIFO with the AW
                  already out (no W beat leaves); 32 with both values of
                  ``inj_mask[6]`` (the record's AW and W leave, its B reaches the
                  client once, as SLVERR, the report after that handshake); 33 on a
                  load and on a store (the first AR or AW grant: the task drains under
                  the fatal abort, ends ``ERR_NONE``, no TIMEOUT, nothing outstanding,
                  ``o_idle``); each case of 31 to 33 with one CTRL_PAR report (info
                  control bit and ID) and one ``o_inj_done``, each followed by a reset
                  and clean tasks
================= =====================================================================

Run for this chapter (``runtests.py --filter '^dma_.*_(vis|sen)$'``): 32 of 32 pass,
also on the RTL with parity on IDs 31 to 33 and the top split into ``ri_dma_creq``,
``ri_dma_inj``, ``ri_dma_ras`` and ``ri_dma_route`` (the figures below were not measured
again on it).
Measured: ``conc_perf`` R 98.2% and W 99.5% busy over the 1,881 cycles in which both
stream at Vision-inference (Sensor-hub 30.1% and 70.5%, its outstanding limits);
``perf`` 99.4% R busy after the first latency at Vision-inference; ``latency``
``o_idle`` 3 cycles after the last response and ARVALID 5 cycles after the offer, in
both configurations. After the row walk started at acceptance and the response FIFO went
to six entries (same tests, same seeds): ``conc_perf`` R 98.6% and W 99.5% (Sensor-hub
unchanged), ``perf`` 97.6%, ARVALID 4 cycles after the offer, ``o_idle`` 3 cycles. The R figures move by about two points with the responder's
random order of the two load IDs (``perf`` at Vision-inference: 98.8% to 100.0% over
ten seeds, 97.5% to 100.0% for the same seeds before the head and request registers;
the realigner and the scratchpad write port never held the reorder buffer back in
``perf``); W loses 0.1 point to the store's two added cycles at task start. The
parity tests were also run with ten seeds each per configuration (no failure). Fault
probes on a copy of the RTL (not kept), each caught by ``dma_parity_*`` or
``dma_parity_fatal_*``: a held job offered anyway, W continuing past a failing
W-order head, a failing response lane not poisoned (caught once the scratchpad model
stopped poisoning the marked lane itself), the B tracker reporting FIFO_CTRL, the
control bit missing from ``info``, the load path's job injection lost, the B tracker
check removed, the read-row injection lost.

Top level with this engine, both configurations (the tests whose names begin with
``dma_rand``, ``err_rd_bus``, ``err_wr_bus``, ``err_rpoison``, ``err_wdog``,
``err_latency``, ``perf_dma``, ``ext_dma``, ``ext_err``, ``err_race_last``, ``err_rmw``
or ``err_fifo``): 40 pass; ``err_rmw_ue_s`` fails as on the
known-issues list; ``err_fifo_ctrl_v``, ``err_fifo_ctrl_s``, ``err_fifo_data_v``,
``err_fifo_data_s`` and ``err_fifo_res_s`` fail on the FIFO IDs they were written for
before the IDs were renumbered 0 to 28 (their first messages name FIFO 0, 3 and 11 in
the old numbering). ``perf_dma_v`` R busy 99.5% (99.7% with the scrubber reading every
cycle), ``ext_dma_v`` 97.1%, ``err_latency_v`` and ``err_latency_s`` the next read 11
cycles after the last response of an aborted load and of an aborted store: the same
figures as before the head and request registers.

Top level on the RTL with parity on IDs 31 to 33 and the split top, Sensor-hub only
(``runtests.py --filter
'^(err_fifo_(ctrl|data)_(creq|cplb|wdog)_s|err_fifo_ctrl_(curv|epoch)_s|err_inj_arm_s|dma_rand_s|err_rd_bus_s|err_wr_bus_s|err_wdog.*_s|err_fifo_ctrl_s|err_fifo_data_s|err_fifo_ctrl_btrk_s|err_fifo_ctrl_word_s|err_fifo_data_word_s)$'``):
18 of 22 pass; ``err_fifo_ctrl_cplb_s`` and ``err_fifo_data_cplb_s`` fail because the
reference model has no writer for ID 32 (it keeps the shot armed and expects every
record, while the block stops at the compute's record B), ``err_fifo_ctrl_curv_s`` and
``err_fifo_ctrl_epoch_s`` because IDs 34 and 35 were not implemented in the decoder of
that run (no storage took the shot). The Vision-inference runs of that set were not made
then (their build was killed for lack of memory on the shared machine); the tests run in
``make test`` in both configurations (README, Which target runs which test).

Synthesis (``make synth``): cells, macros, area and setup slack of both configurations:
(README, synthesis table). The worst Sensor-hub path runs from ``i_abort`` into the store
result register (22 logic levels), the worst Vision-inference path from the load result
register to ``o_ld_result``; the unit has no input-to-output path. Every ``o_spm_rd_*``
and ``o_spm_wr_*`` output is a flip-flop output, and ``i_spm_rd_ready`` and
``i_spm_wr_ready`` reach only the enables of the next-request registers.

Known limitations
-----------------

* A row takes at least one burst, so tasks of rows shorter than 16 beats are limited by
  the outstanding-read limit (and the job FIFO of the same depth) rather than by the
  reorder buffer, and stream below one beat per cycle against long latencies.
* The fetch return buffer (16 beats) and the store W buffer (32 beats) are flip-flop
  FIFOs; at 256-bit beats they are about 4 and 9 kbit of registers.
* The issue-time FIFOs of the watchdog are flip-flops: 80 entries of 32 bits at
  Vision-inference (2,560 flip-flops), 10 at Sensor-hub.
* The write port's next-request register doubles the port's output register (word
  address, data, strobes and poison: 307 flip-flops at Vision-inference, 85 at
  Sensor-hub); it is the cost of driving the port from flip-flops with the scratchpad
  ready reaching only register enables.
* A parity error of a record AW or W request (ID 31) stops that record and every later
  one, and a held W beat stops W for the store too, until reset (as ID 28 does); a held
  fetch request leaves its descriptor unread. The block is fatal then in any case.
* A W-order parity error (ID 28) stops W for both sources until reset, so the
  completion records already handed to the completion writer are not all written after
  it (the errors chapter's fatal state writes them for every other fatal error).
