Architecture
============

Block diagram
-------------

::

              APB4 (i_pclk)                       AXI4 manager + poison (i_clk)
                   |                                          ^
             +-----v------+   csr / status    +---------------+------------------+
             |  ri_ras    |<----------------->|  ri_dma: AXI manager, DMA engine,|
             | regs, CDC, |                   |  read reorder buffer, watchdog   |
             | error log, |   +-----------+   +---+-------------------+----------+
             | interrupts |   |  ri_cp    |<------+ fetch/completion  | DMA rd/wr
             +------------+   | ring, DQ, |   tasks                   |
                              | loop nest |                           v
                              +--+--+--+--+      +----------------------------------+
                     weight jobs |  |  | fills   |  ri_spm: 16 banks, SECDED, poison, |
                                 v  |  v         |  per-bank arbiters, scrubber       |
                          +------+  | +-------+  +--+--------+---------+--------+-----+
                          |ri_wsd|<-+-|ri_awin|<----+ window | weights | vpp rd/wr
                          +--+---+  | +---+---+     |        |         |
                       tiles |      |     | activations       |         |
                          +--v---+  |     v                   |         |
                          |ri_bsch+-+->ri_mac (32 x 16)       |         |
                          +--+---+  |     | products          |         |
                   row tags  |      |     v                   |         |
                             +------+->ri_acc (2 banks) --> ri_vpp -----+
                                    vpp jobs

Units
-----

============ =============================================================================
unit         function
============ =============================================================================
ri_cp        descriptor ring fetch, parity-protected queue, descriptor checks, loop nest
             for compute, band streaming through double-buffered scratchpad regions
             with load/compute/store barriers, completion records, abort sequencing
ri_dma       3-D strided unaligned transfers, read reorder buffer, outstanding tracking,
             watchdog, AXI channel arbitration and ID assignment
ri_spm       banked SECDED scratchpad with poison, per-bank arbiters with starvation
             counters, correct-on-read write-back, scrubber
ri_wsd       weight stream decoder: block-row cursors, header/column/value fetch, format
             checks, tile queue
ri_bsch      bitmap scheduler: priority encoders, slot packer, issue gating, delay lines
ri_awin      activation window: im2col fill, double-buffered window, per-slot select
ri_mac       MAC array, three pipeline stages
ri_acc       segmented reduction, accumulator buffer with SECDED, forwarding, ping-pong banks
ri_vpp       post-processor: bias, requantization, activation, output transpose and writes
ri_ras       APB subordinate, register CDC, register file, error log, counters, interrupts
============ =============================================================================

All unit-to-unit transfers are valid/ready handshakes (or fixed-latency responses where the
requester reserved space) carrying package structs. The compute pipeline from the bitmap
scheduler's issue stage to the accumulator write never stalls: a group is issued only when
its window buffer is full and its accumulator bank is allocated.

Configurations
--------------

One RTL, parameterized by ``ri_npu_top``'s ``CONFIG`` (package ``ri_cfg_pkg``):

=========================================== ======================== =====================
parameter                                   Vision-inference (0)     Sensor-hub (1)
=========================================== ======================== =====================
weight slots x pixel lanes (INT8 MAC/cycle) 32 x 16 (512)            4 x 4 (16)
activation window (channels x pixels)       64 x 16, double-buffered 16 x 4
scratchpad                                  1 MiB, 16 banks, 256 b   32 KiB, 4 banks, 64 b
accumulator buffer                          64 KiB, 2 banks          4 KiB, 2 banks
AXI data / outstanding reads / writes       256 / 32 / 16            64 / 4 / 2
descriptor queue                            16                       4
read reorder buffer                         256 beats                64 beats
=========================================== ======================== =====================

Clocks and resets
-----------------

Two asynchronous domains: the core clock ``i_clk`` (400 MHz target on ASAP7) and the APB
clock ``i_pclk`` (100 MHz). Each reset is asserted asynchronously and released
synchronously by a reset synchronizer (``ri_reset_sync``) per domain; all other flops use
synchronous active-low reset. The only crossing is the register access path inside
``ri_ras``: one access at a time through a request/acknowledge handshake synchronizer, and
two-flop synchronizers for level status. An APB access while the core domain is in reset
completes with PSLVERR.

Deviations from the block-level architecture
--------------------------------------------

* Completion-record statistics: ``nz_macs`` counts non-zero weight slot issues times
  ``NUM_LANES`` (partial last pixel groups included), which the hardware can count per cycle
  without knowing the pixel count of the group in flight.
* All features of the block-level architecture are first-release features. Anything
  not built yet is named, with its reason, in the README's known issues.
* Band streaming keeps the weight image, the parameter records and a residual tensor
  resident in the scratchpad (loaded by DMA commands before the compute command); only
  the input and output tensors stream, and pool commands take resident operands only.
  The descriptor has no room for more external addresses, and weights are read once per
  pixel group, so they are not worth streaming per band.
* The external tensor's pitches are also the buffer's pitches, and the output pixels are
  dense (``out_pix_pitch = out_c`` elements), so a band store writes exactly the output
  bytes (data formats chapter).
* Average pooling divides by the window size through the per-channel multiplier (INT8)
  or scale (BF16) of the parameter record rather than a built-in reciprocal table, so
  global average pooling over any plane size uses the same path (numerics chapter).
