// ri_wsd_bload: base-table load of the weight stream decoder's cursor walker. Started by
// the walker when a job needs a new table (i_start), it waits until every segment in
// flight is written back (i_drained), takes the image fields and the pass's br_base into
// registers, then reads every pointer of the pass as two 4-byte halves, checks each
// (POISON, PTR_BOUND, PTR_ORDER, VAL_BYTES of an empty block row) and writes the base
// cursor {first tile, first value offset, end tile, end value offset} of entry b-1 with
// pointer b; then it reads the first column index of every non-empty block row, checks it
// (POISON, COL_RANGE) and writes it with the entry's base fields, which it reads again
// from the table for that (one read-port cycle, the write the cycle after). The walker's
// cursor table (ri_wsd_walker) gives this module its read port while o_rd_own and its
// write port while o_we (the load and the write-backs never overlap). Parity: a
// single-shot injection (i_inj_cur) flips the parity bit of the field a write brings in;
// a base entry read for a first-column address is checked (o_perr). Handshakes: load
// reads valid/ready, a read offered stays offered; responses in order. Latency: the load
// takes about 4 x br_cnt cycles; o_done is high in its last cycle.
module ri_wsd_bload
  import ri_cfg_pkg::*;
  import ri_pkg::*;
  import ri_wsd_pkg::*;
#(
    parameter cfg_t CFG = CFG_VISION,
    localparam int unsigned WB = CFG.WORD_BITS,
    localparam int unsigned NSUB = WB / SUB_BITS,
    localparam int unsigned EW = acc_entry_w(CFG)
) (
    input  logic                    i_clk,            // clock
    input  logic                    i_rst_n,          // synchronous reset, active low
    /* verilator lint_off UNUSEDSIGNAL */  // image bases and sizes only
    input  layer_t                  i_layer,          // layer of the running command
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_flush,          // drop the load and the table
    input  logic                    i_halt,           // a check failed: stop
    // control from the walker
    input  logic                    i_start,          // a job waits for a new table
    input  logic        [     15:0] i_br_base,        // its pass's block row of entry 0
    input  logic        [      7:0] i_br_cnt,         // its pass's entries
    input  logic                    i_drained,        // no segment in flight
    output logic                    o_fsm_idle,       // no load running
    output logic                    o_done,           // the load ends this cycle
    output logic                    o_base_ok,        // the table is loaded
    output logic        [     15:0] o_base_br,        // br_base of the table
    output logic                    o_sig_same,       // i_layer's image is the table's
    // load reads (the load owns the metadata port while o_ld_active)
    output logic                    o_ld_active,      // base-table load in progress
    output logic                    o_ld_req_valid,   // read offered
    input  logic                    i_ld_req_ready,   // read accepted
    output wsd_ld_tag_t             o_ld_req_tag,     // item address and kind
    input  logic                    i_ld_rsp_valid,   // read data returned
    input  wsd_ld_tag_t             i_ld_rsp_tag,     // tag of the returned read
    input  logic        [   WB-1:0] i_ld_rsp_data,    // word
    input  logic        [ NSUB-1:0] i_ld_rsp_poison,  // poison per 64-bit sub-word
    // cursor table of the walker
    output logic                    o_rd_own,         // the load drives the read address
    output logic                    o_re,             // read of the load
    output logic        [   EW-1:0] o_raddr,          // its entry
    input  wsd_base_t               i_rd_base,        // base fields at the table output
    input  logic                    i_rd_bpar,        // their stored parity bit
    output logic                    o_we,             // write of the load
    output logic        [   EW-1:0] o_waddr,          // its entry
    output wsd_base_t               o_wbase,          // base fields
    output logic                    o_wbpar,          // their parity bit
    output logic        [COL_W-1:0] o_wcol0,          // first column index
    output logic                    o_wcpar,          // its parity bit
    // status and parity
    output wsd_ferr_t               o_err,            // failed check (one cycle)
    input  logic                    i_inj_cur,        // flip this cursor-table write
    output logic                    o_perr,           // base entry read failed its check
    output logic                    o_idle            // no load running, no read out
);

  localparam int unsigned WBY = CFG.WORD_BITS / 8;
  localparam int unsigned WBYW = $clog2(WBY);
  localparam int unsigned PCNT_W = ENT_W + 2;  // pointer halves counter

  typedef enum logic [2:0] {
    LS_IDLE  = 3'd0,  // no load
    LS_DRAIN = 3'd1,  // wait until every segment in flight is written back
    LS_PTR   = 3'd2,  // read and check the pointers
    LS_COL   = 3'd3   // read and check the first column index of each block row
  } ld_state_e;

  // ------------------------------------------------------------ state
  logic                   base_ok_r;
  logic      [      15:0] base_br_r;
  logic      [SPM_AW-1:0] sig_ptr_r;
  logic      [      19:0] sig_tiles_r;
  logic      [      19:0] sig_vbytes_r;
  logic      [SPM_AW-1:0] col_base_r;  // column array base of the table being loaded
  ld_state_e              ld_st_r;
  logic      [PCNT_W-1:0] pi_r;  // pointer halves issued
  logic      [PCNT_W-1:0] pr_r;  // pointer halves returned
  logic      [      31:0] ptile_r;  // tile half of the pointer being assembled
  logic                   ptpois_r;
  logic      [      31:0] prev_tile_r;  // previous complete pointer
  logic      [      31:0] prev_voff_r;
  logic      [   ENT_W:0] c_rd_e_r;  // next entry read in the column phase
  logic                   c_out_vld_r;  // entry c_out_e_r waits for its column read
  logic      [   ENT_W:0] c_out_e_r;
  logic                   c_hold_r;  // the table output holds entry c_out_e_r
  logic                   creq_vld_r;  // first-column read of an entry, offered
  logic      [   ENT_W:0] creq_e_r;
  logic      [SPM_AW-1:0] creq_addr_r;
  logic                   cw_vld_r;  // first column returned: re-read its entry
  logic      [    EW-1:0] cw_e_r;
  logic      [ COL_W-1:0] cw_col_r;
  logic                   cw_flip_r;
  logic                   cr_vld_r;  // re-read entry at the table output: write it
  logic      [    EW-1:0] cr_e_r;
  logic      [ COL_W-1:0] cr_col_r;
  logic                   cr_flip_r;
  logic      [       4:0] ld_out_r;  // load reads outstanding
  logic                   ld_pend_r;  // load read offered and not yet accepted

  // ------------------------------------------------------------ combinational signals
  logic      [PCNT_W-1:0] ptr_halves;
  logic                   ptr_req;
  logic                   col_req;
  logic                   ld_fire;
  logic                   c_next;  // the column phase moves to its next entry
  logic                   c_take;  // the waiting entry is done (request registered or none)
  logic                   c_nonempty;  // the waiting entry's block row has a tile
  logic                   c_read;  // the column phase reads the table
  logic                   ptr_done;
  logic                   col_done;
  logic                   flip_base;
  logic                   flip_col0;
  logic      [      31:0] rsp_dword;
  logic      [ COL_W-1:0] rsp_col;
  logic                   rsp_pois;
  logic                   rsp_ptr_v;
  logic                   rsp_col_v;
  wsd_ferr_t              err_ptr;
  wsd_ferr_t              err_col;
  logic                   base_we;
  logic      [    EW-1:0] base_waddr;
  wsd_base_t              base_wdata;
  logic                   col0_we;

  // ------------------------------------------------------------ load FSM
  assign ptr_halves = PCNT_W'({i_br_cnt, 1'b0}) + PCNT_W'(2);
  assign ptr_done = (pi_r == ptr_halves) && (pr_r == ptr_halves);
  assign col_done   = (c_rd_e_r == {1'b0, i_br_cnt}) && !c_out_vld_r && (ld_out_r == '0) &&
      !cw_vld_r && !cr_vld_r && !creq_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ld_st_r   <= LS_IDLE;
      base_ok_r <= 1'b0;
    end else begin
      case (ld_st_r)
        LS_IDLE: begin
          if (i_start && !i_halt) begin
            ld_st_r <= LS_DRAIN;
          end
        end
        LS_DRAIN: begin
          if (i_drained) begin
            ld_st_r   <= LS_PTR;
            base_ok_r <= 1'b0;
          end
        end
        LS_PTR: begin
          if (ptr_done) begin
            ld_st_r <= LS_COL;
          end
        end
        LS_COL: begin
          if (col_done) begin
            ld_st_r   <= LS_IDLE;
            base_ok_r <= 1'b1;
          end
        end
        default: ld_st_r <= LS_IDLE;
      endcase
    end
  end

  assign o_fsm_idle = (ld_st_r == LS_IDLE);
  assign o_done = (ld_st_r == LS_COL) && col_done;
  assign o_base_ok = base_ok_r;
  assign o_base_br = base_br_r;
  assign o_sig_same = (i_layer.wt_ptr_base == sig_ptr_r) && (i_layer.wt_tiles == sig_tiles_r) &&
      (i_layer.wt_val_bytes == sig_vbytes_r);

  // Image signature and pass of the table, taken when the load starts. The load's read
  // addresses come from these registers, not from i_layer, so no unit input reaches the
  // metadata port's address combinationally.
  always_ff @(posedge i_clk) begin
    if (ld_st_r == LS_DRAIN && i_drained) begin
      base_br_r    <= i_br_base;
      sig_ptr_r    <= i_layer.wt_ptr_base;
      sig_tiles_r  <= i_layer.wt_tiles;
      sig_vbytes_r <= i_layer.wt_val_bytes;
      col_base_r   <= i_layer.wt_col_base;
    end
  end

  // ------------------------------------------------------------ load read requests
  assign ptr_req        = (ld_st_r == LS_PTR) && (pi_r != ptr_halves);
  assign col_req        = (ld_st_r == LS_COL) && creq_vld_r;
  // The port passes to the load only after the drain, so the segments in flight finish.
  assign o_ld_active    = (ld_st_r == LS_PTR) || (ld_st_r == LS_COL);
  // After a failed check no new read starts; a read already offered stays offered.
  assign o_ld_req_valid = (!i_halt || ld_pend_r) && (ptr_req || col_req);
  assign ld_fire        = o_ld_req_valid && i_ld_req_ready;

  always_comb begin
    o_ld_req_tag = '0;
    if (ld_st_r == LS_PTR) begin
      o_ld_req_tag.kind  = pi_r[0] ? LD_PTR_VOFF : LD_PTR_TILE;
      o_ld_req_tag.index = pi_r[ENT_W+1:1];
      o_ld_req_tag.addr  = sig_ptr_r + SPM_AW'({base_br_r, 3'b000}) + SPM_AW'({pi_r, 2'b00});
    end else begin
      o_ld_req_tag.kind  = LD_COL0;
      o_ld_req_tag.index = creq_e_r;
      o_ld_req_tag.addr  = creq_addr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pi_r     <= '0;
      pr_r     <= '0;
      ld_out_r <= '0;
    end else begin
      if (ld_st_r == LS_DRAIN) begin
        pi_r <= '0;
        pr_r <= '0;
      end else begin
        if (ld_fire && ptr_req) begin
          pi_r <= pi_r + 1'b1;
        end
        if (rsp_ptr_v) begin
          pr_r <= pr_r + 1'b1;
        end
      end
      ld_out_r <= ld_out_r + 5'(ld_fire) - 5'(i_ld_rsp_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ld_pend_r <= 1'b0;
    end else begin
      ld_pend_r <= o_ld_req_valid && !i_ld_req_ready;
    end
  end

  // Column phase: read the entry, then register the request for its first column index
  // (the request register holds it until accepted). The table has one write port and
  // whole-entry writes, so a returned first column is written with the entry's base
  // fields: the entry is re-read (cw stage, taking the read port that cycle) and written
  // the cycle after (cr stage). An entry whose output was displaced by a re-read before
  // its request was registered is read again.
  assign c_nonempty = (i_rd_base.tile0 < i_rd_base.tile_end);
  assign c_take = (ld_st_r == LS_COL) && !i_halt && c_out_vld_r && c_hold_r &&
      (!c_nonempty || !creq_vld_r || (ld_fire && col_req));
  assign c_next = (ld_st_r == LS_COL) && !i_halt && (!c_out_vld_r || c_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || ld_st_r != LS_COL) begin
      creq_vld_r <= 1'b0;
    end else if (c_take && c_nonempty) begin
      creq_vld_r <= 1'b1;
    end else if (ld_fire && col_req) begin
      creq_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_take && c_nonempty) begin
      creq_e_r    <= c_out_e_r;
      creq_addr_r <= col_base_r + SPM_AW'({i_rd_base.tile0, 1'b0});
    end
  end
  assign c_read = (ld_st_r == LS_COL) && !cw_vld_r &&
      ((c_next && c_rd_e_r != {1'b0, i_br_cnt}) || (c_out_vld_r && !c_hold_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || ld_st_r != LS_COL) begin
      c_rd_e_r    <= '0;
      c_out_vld_r <= 1'b0;
      c_out_e_r   <= '0;
      c_hold_r    <= 1'b0;
    end else begin
      if (c_next) begin
        c_out_vld_r <= (c_rd_e_r != {1'b0, i_br_cnt});
        c_out_e_r   <= c_rd_e_r;
        if (c_rd_e_r != {1'b0, i_br_cnt}) begin
          c_rd_e_r <= c_rd_e_r + 1'b1;
        end
      end
      // The output holds the waiting entry after its own read, until another read.
      if (cw_vld_r) begin
        c_hold_r <= 1'b0;
      end else if (c_read) begin
        c_hold_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cw_vld_r <= 1'b0;
      cr_vld_r <= 1'b0;
    end else begin
      cw_vld_r <= col0_we;
      cr_vld_r <= cw_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (col0_we) begin
      cw_e_r    <= i_ld_rsp_tag.index[EW-1:0];
      cw_col_r  <= rsp_col;
      cw_flip_r <= flip_col0;
    end
    if (cw_vld_r) begin
      cr_e_r    <= cw_e_r;
      cr_col_r  <= cw_col_r;
      cr_flip_r <= cw_flip_r;
    end
  end

  // ------------------------------------------------------------ load responses
  always_comb begin
    rsp_dword = i_ld_rsp_data[32*i_ld_rsp_tag.addr[WBYW-1:2]+:32];
    rsp_col   = i_ld_rsp_data[16*i_ld_rsp_tag.addr[WBYW-1:1]+:16];
    rsp_pois  = i_ld_rsp_poison[0];
    for (int s = 0; s < NSUB; s++) begin
      if (32'(i_ld_rsp_tag.addr[WBYW-1:0] >> 3) == s) begin
        rsp_pois = i_ld_rsp_poison[s];
      end
    end
  end

  assign rsp_ptr_v = i_ld_rsp_valid && (i_ld_rsp_tag.kind != LD_COL0);
  assign rsp_col_v = i_ld_rsp_valid && (i_ld_rsp_tag.kind == LD_COL0);

  always_ff @(posedge i_clk) begin
    if (rsp_ptr_v && i_ld_rsp_tag.kind == LD_PTR_TILE) begin
      ptile_r  <= rsp_dword;
      ptpois_r <= rsp_pois;
    end
    if (rsp_ptr_v && i_ld_rsp_tag.kind == LD_PTR_VOFF) begin
      prev_tile_r <= ptile_r;
      prev_voff_r <= rsp_dword;
    end
  end

  // Pointer checks when its second half arrives; entry b-1 is complete with pointer b.
  always_comb begin
    logic [15:0] brow;
    logic        pois;
    logic        first;
    err_ptr      = '0;
    brow         = base_br_r + 16'(i_ld_rsp_tag.index);
    pois         = ptpois_r || rsp_pois;
    first        = (i_ld_rsp_tag.index == '0);
    err_ptr.addr = i_ld_rsp_tag.addr - SPM_AW'(4);
    err_ptr.brow = brow;
    if (rsp_ptr_v && i_ld_rsp_tag.kind == LD_PTR_VOFF) begin
      if (pois) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_POISON;
      end else if ((ptile_r > 32'(i_layer.wt_tiles)) ||
                   (rsp_dword > 32'(i_layer.wt_val_bytes))) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_PTR_BOUND;
      end else if (!first && ((ptile_r < prev_tile_r) || (rsp_dword < prev_voff_r))) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_PTR_ORDER;
      end else if (!first && (ptile_r == prev_tile_r) && (rsp_dword != prev_voff_r)) begin
        err_ptr.valid = 1'b1;
        err_ptr.check = FMT_VAL_BYTES;
        err_ptr.brow  = brow - 16'd1;
      end
    end
  end

  assign base_we = rsp_ptr_v && (i_ld_rsp_tag.kind == LD_PTR_VOFF) &&
      (i_ld_rsp_tag.index != '0) && !err_ptr.valid;
  assign base_waddr = EW'(i_ld_rsp_tag.index - 1'b1);
  assign base_wdata = '{
          tile0: prev_tile_r[TIDX_W-1:0],
          voff0: prev_voff_r[VOFF_W-1:0],
          tile_end: ptile_r[TIDX_W-1:0],
          voff_end: rsp_dword[VOFF_W-1:0]
      };

  // First column index checks.
  always_comb begin
    err_col      = '0;
    err_col.addr = i_ld_rsp_tag.addr;
    err_col.brow = base_br_r + 16'(i_ld_rsp_tag.index);
    if (rsp_col_v) begin
      if (rsp_pois) begin
        err_col.valid = 1'b1;
        err_col.check = FMT_POISON;
      end else if (rsp_col >= i_layer.kc_total) begin
        err_col.valid = 1'b1;
        err_col.check = FMT_COL_RANGE;
      end
    end
  end

  assign col0_we  = rsp_col_v && !err_col.valid;

  // ------------------------------------------------------------ cursor table access
  // Reads: the column phase's entry, or an entry to re-read (which takes the port first).
  assign o_rd_own = (ld_st_r == LS_COL) || cw_vld_r;
  assign o_re     = c_read || cw_vld_r;
  always_comb begin
    o_raddr = (c_out_vld_r && !c_hold_r) ? c_out_e_r[EW-1:0] : c_rd_e_r[EW-1:0];
    if (cw_vld_r) begin
      o_raddr = cw_e_r;
    end
  end

  // Writes, never two in a cycle: a pointer (base fields; the first column is not valid
  // yet and written zero with even parity) or a first column (with the re-read base fields
  // and their stored parity bit). A single-shot injection flips the parity bit of the field
  // the write brings in.
  assign flip_base = i_inj_cur && base_we;
  assign flip_col0 = i_inj_cur && col0_we;
  assign o_we      = base_we || cr_vld_r;

  always_comb begin
    if (base_we) begin
      o_waddr = base_waddr;
      o_wbase = base_wdata;
      o_wbpar = (^base_wdata) ^ flip_base;
      o_wcol0 = '0;
      o_wcpar = 1'b0;
    end else begin
      o_waddr = cr_e_r;
      o_wbase = i_rd_base;
      o_wbpar = i_rd_bpar;
      o_wcol0 = cr_col_r;
      o_wcpar = (^cr_col_r) ^ cr_flip_r;
    end
  end

  // The base entry of the column phase is checked where its first-tile address is used.
  assign o_perr = c_take && c_nonempty && ((^i_rd_base) != i_rd_bpar);

  // ------------------------------------------------------------ status
  assign o_err  = err_ptr.valid ? err_ptr : err_col;

  assign o_idle = (ld_st_r == LS_IDLE) && (ld_out_r == '0);

`ifndef SYNTHESIS
  a_ld_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_ld_req_valid && !i_ld_req_ready) |=> o_ld_req_valid)
  else $error("ri_wsd_bload: load request withdrawn");
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(base_we && cr_vld_r))
  else $error("ri_wsd_bload: two cursor-table writes in one cycle");
`endif

endmodule
