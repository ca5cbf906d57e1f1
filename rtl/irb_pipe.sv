// One row pipeline: fetch, VNU front, check node, VNU back and write-back.
// A row enters when the scheduler issues it and writes back exactly L_row cycles later, and a new row
// can enter every T_row cycles. The row's table entry waits in a small ring that every stage indexes
// with its own pointer, because all stage latencies are fixed. Old check messages live in one edge
// RAM per lane, and the full extrinsic of each lane waits for the check node in a small RAM ring.
module irb_pipe
  import irb_pkg::*;
#(
    parameter int unsigned CTX_N = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Constants of the launched job, and the list constants of each context
    input field_e              i_field,
    input dc_t                 i_dc_max,
    input offset_t [CTX_N-1:0] i_offset,
    input scale_t  [CTX_N-1:0] i_scale,

    // Issue
    input logic               i_issue_valid,
    input ctx_t               i_issue_ctx,
    input row_t               i_issue_row,
    input col_t  [DC_MAX-1:0] i_issue_cols,
    input prow_t              i_issue_slot,
    input logic               i_issue_first_iter,
    input logic  [DC_MAX-1:0] i_issue_first_touch,

    // Channel list preparation: announcements to this pipeline and generator starts
    input logic                      i_ann_valid,
    input ctx_t                      i_ann_ctx,
    input logic                      i_prep_valid,
    input sym_samples_t [DC_MAX-1:0] i_prep_samples,
    input chan_par_t    [DC_MAX-1:0] i_prep_par,
    input mod_e                      i_prep_mod,

    // Posteriors, FETCH_LAT - 1 cycles after issue
    input list_t [DC_MAX-1:0] i_post,

    // Decisions, WRITE_LAT cycles ahead of the write-back, and each column's decision before the row
    output logic              o_dec_valid,
    output ctx_t              o_dec_ctx,
    output row_t              o_dec_row,
    output col_t [DC_MAX-1:0] o_dec_cols,
    output sym_t [DC_MAX-1:0] o_dec_sym,
    output sym_t [DC_MAX-1:0] o_dec_old,

    // Write-back, L_row cycles after issue; a dropped row writes no message
    output logic               o_wb_valid,
    output ctx_t               o_wb_ctx,
    output row_t               o_wb_row,
    output list_t [DC_MAX-1:0] o_wb_post,
    input  logic               i_wb_drop
);

  localparam int unsigned META_DEPTH = 16;
  localparam int unsigned META_W = $clog2(META_DEPTH);
  localparam int unsigned EXT_DEPTH = 8;
  localparam int unsigned EXT_W = $clog2(EXT_DEPTH);
  localparam int unsigned EDGE_DEPTH = 2 * PIPE_ROWS;
  localparam int unsigned EDGE_AW = $clog2(EDGE_DEPTH);
  localparam int unsigned CNU_LAT_MAX = ECN_LAG * (DC_MAX - DC_MIN) + NM_MAX + CNU_EXTRA;
  localparam int unsigned CNU_TAP_W = $clog2(CNU_LAT_MAX);
  localparam int unsigned CHAN_QUEUE = 2;
  localparam int unsigned TAG_DEPTH = 8;
  localparam int unsigned TAG_W = $clog2(TAG_DEPTH);
  localparam int unsigned INFLIGHT_W = $clog2(META_DEPTH + 1);
  localparam int unsigned OLD_DEPTH = 8;
  localparam int unsigned OLD_W = $clog2(OLD_DEPTH);

  typedef logic [META_W-1:0] meta_ptr_t;
  typedef logic [EXT_W-1:0] ext_ptr_t;
  typedef logic [EDGE_AW-1:0] edge_addr_t;
  typedef logic [OLD_W-1:0] old_ptr_t;

  typedef struct packed {
    ctx_t              ctx;
    row_t              row;
    col_t [DC_MAX-1:0] cols;
    prow_t             slot;
    logic              first_iter;
    logic [DC_MAX-1:0] first_touch;
  } meta_t;

  typedef struct packed {
    ctx_t  ctx;
    row_t  row;
    prow_t slot;
  } wb_meta_t;

  // Both contexts share the RAM, context 1 above context 0
  function automatic edge_addr_t edge_addr(ctx_t ctx, prow_t slot);
    return ctx == ctx_t'(1) ? edge_addr_t'(slot) + edge_addr_t'(PIPE_ROWS) : edge_addr_t'(slot);
  endfunction

  localparam list_t EMPTY_LIST = '0;

  // Decision of a posterior as the VNU back makes it, so also of a channel list
  function automatic sym_t decision_of(val_t floor_val, sym_t top_sym, field_e field);
    return floor_val == val_t'(vmax_of(field)) ? '0 : top_sym;
  endfunction

  // Row ring
  meta_t                      meta_q        [META_DEPTH];
  meta_ptr_t                  meta_wr_r;
  meta_ptr_t                  meta_read_r;
  meta_ptr_t                  meta_select_r;
  meta_ptr_t                  meta_cnu_r;
  meta_ptr_t                  meta_back_r;
  meta_ptr_t                  meta_wb_r;
  logic      [INFLIGHT_W-1:0] inflight_r;

  // Issue delay line
  logic      [ FETCH_LAT-1:0] issue_sr_r;
  logic                       read_fire;
  logic                       select_fire;

  assign read_fire   = issue_sr_r[FETCH_READ_OFS-1];
  assign select_fire = issue_sr_r[FETCH_LAT-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      issue_sr_r <= '0;
    end else begin
      issue_sr_r <= {issue_sr_r[FETCH_LAT-2:0], i_issue_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue_valid) begin
      meta_q[meta_wr_r] <= '{
          ctx: i_issue_ctx,
          row: i_issue_row,
          cols: i_issue_cols,
          slot: i_issue_slot,
          first_iter: i_issue_first_iter,
          first_touch: i_issue_first_touch
      };
    end
  end

  // Stage events
  logic front_out_valid;
  logic cnu_out_valid;
  logic back_out_valid;
  logic [DC_MAX-1:0] front_out_valid_lane;
  logic [DC_MAX-1:0] back_out_valid_lane;

  assign front_out_valid = front_out_valid_lane[0];
  assign back_out_valid  = back_out_valid_lane[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      meta_wr_r     <= '0;
      meta_read_r   <= '0;
      meta_select_r <= '0;
      meta_cnu_r    <= '0;
      meta_back_r   <= '0;
      meta_wb_r     <= '0;
      inflight_r    <= '0;
    end else begin
      if (i_issue_valid) meta_wr_r <= meta_wr_r + 1'b1;
      if (read_fire) meta_read_r <= meta_read_r + 1'b1;
      if (select_fire) meta_select_r <= meta_select_r + 1'b1;
      if (front_out_valid) meta_cnu_r <= meta_cnu_r + 1'b1;
      if (cnu_out_valid) meta_back_r <= meta_back_r + 1'b1;
      if (back_out_valid) meta_wb_r <= meta_wb_r + 1'b1;
      inflight_r <= inflight_r + INFLIGHT_W'(i_issue_valid) - INFLIGHT_W'(back_out_valid);
    end
  end

  // Each stage reads only its own fields of the row record
  /* verilator lint_off UNUSEDSIGNAL */
  meta_t meta_read;
  meta_t meta_select;
  meta_t meta_cnu;
  meta_t meta_back;
  meta_t meta_wb;
  /* verilator lint_on UNUSEDSIGNAL */

  assign meta_read   = meta_q[meta_read_r];
  assign meta_select = meta_q[meta_select_r];
  assign meta_cnu    = meta_q[meta_cnu_r];
  assign meta_back   = meta_q[meta_back_r];
  assign meta_wb     = meta_q[meta_wb_r];

  // Write-back registers
  logic                      wb1_valid_r;
  wb_meta_t                  wb1_meta_r;
  list_t    [    DC_MAX-1:0] wb1_post_r;
  list_t    [    DC_MAX-1:0] wb1_msg_r;
  logic                      wb2_valid_r;
  wb_meta_t                  wb2_meta_r;
  list_t    [    DC_MAX-1:0] wb2_post_r;
  list_t    [    DC_MAX-1:0] wb2_msg_r;

  // Per-lane datapath
  list_t    [    DC_MAX-1:0] edge_rd_data;
  list_t    [    DC_MAX-1:0] edge_q_r;
  list_t    [    DC_MAX-1:0] chan_list;
  sym_t     [    DC_MAX-1:0] chan_hd;
  logic     [    DC_MAX-1:0] chan_valid;
  list_t    [    DC_MAX-1:0] front_post_r;
  list_t    [    DC_MAX-1:0] front_old_r;
  sym_t     [    DC_MAX-1:0] front_h_r;
  list_t    [    DC_MAX-1:0] front_trunc;
  list_t    [    DC_MAX-1:0] front_ext;
  list_t    [    DC_MAX-1:0] ext_rd_data;
  list_t    [    DC_MAX-1:0] cnu_lists;
  list_t    [    DC_MAX-1:0] back_post;
  list_t    [    DC_MAX-1:0] back_msg;
  sym_t     [    DC_MAX-1:0] back_dec;

  // Channel list queue, two rows deep per lane
  list_t    [    DC_MAX-1:0] chan_queue_r       [CHAN_QUEUE];
  logic     [CHAN_QUEUE-1:0] chan_queue_valid_r;
  ctx_t     [CHAN_QUEUE-1:0] chan_queue_ctx_r;
  logic                      chan_push;
  logic                      chan_pop;

  // Context tags of the announcements whose lists are on the way, in announcement order
  ctx_t     [ TAG_DEPTH-1:0] tag_ctx_r;
  logic     [     TAG_W-1:0] tag_wr_r;
  logic     [     TAG_W-1:0] tag_rd_r;
  logic     [       TAG_W:0] tag_count_r;
  logic                      tag_pop;

  assign tag_pop = chan_valid[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tag_wr_r    <= '0;
      tag_rd_r    <= '0;
      tag_count_r <= '0;
    end else begin
      if (i_ann_valid) tag_wr_r <= tag_wr_r + 1'b1;
      if (tag_pop) tag_rd_r <= tag_rd_r + 1'b1;
      tag_count_r <= tag_count_r + (TAG_W + 1)'(i_ann_valid) - (TAG_W + 1)'(tag_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ann_valid) tag_ctx_r[tag_wr_r] <= i_ann_ctx;
  end

  assign chan_push = chan_valid[0];
  assign chan_pop  = select_fire && meta_select.first_iter;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      chan_queue_valid_r <= '0;
    end else begin
      unique case ({
        chan_push, chan_pop
      })
        2'b10: begin
          if (chan_queue_valid_r[0]) chan_queue_valid_r[1] <= 1'b1;
          else chan_queue_valid_r[0] <= 1'b1;
        end
        2'b01:   chan_queue_valid_r <= {1'b0, chan_queue_valid_r[1]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    unique case ({
      chan_push, chan_pop
    })
      2'b10: begin
        if (chan_queue_valid_r[0]) chan_queue_r[1] <= chan_list;
        else chan_queue_r[0] <= chan_list;
      end
      2'b01:   chan_queue_r[0] <= chan_queue_r[1];
      2'b11: begin
        if (chan_queue_valid_r[1]) begin
          chan_queue_r[0] <= chan_queue_r[1];
          chan_queue_r[1] <= chan_list;
        end else begin
          chan_queue_r[0] <= chan_list;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    unique case ({
      chan_push, chan_pop
    })
      2'b10: begin
        if (chan_queue_valid_r[0]) chan_queue_ctx_r[1] <= tag_ctx_r[tag_rd_r];
        else chan_queue_ctx_r[0] <= tag_ctx_r[tag_rd_r];
      end
      2'b01:   chan_queue_ctx_r[0] <= chan_queue_ctx_r[1];
      2'b11: begin
        if (chan_queue_valid_r[1]) begin
          chan_queue_ctx_r[0] <= chan_queue_ctx_r[1];
          chan_queue_ctx_r[1] <= tag_ctx_r[tag_rd_r];
        end else begin
          chan_queue_ctx_r[0] <= tag_ctx_r[tag_rd_r];
        end
      end
      default: ;
    endcase
  end

  // Early read of the extrinsic ring, two cycles ahead of the check node output. A row's mark is
  // cleared once it has passed the tap. Otherwise a launch with deeper rows, which moves the tap, would
  // meet the marks of the previous job's last rows a second time and read the ring for them again.
  logic     [CNU_LAT_MAX-1:0] cnu_sr_r;
  logic     [CNU_LAT_MAX-1:0] cnu_live_r;
  logic     [  CNU_TAP_W-1:0] ext_tap_r;
  logic                       ext_read_fire;
  ext_ptr_t                   ext_wr_r;
  ext_ptr_t                   ext_rd_r;

  always_ff @(posedge i_clk) begin
    ext_tap_r <= CNU_TAP_W'(cnu_lat_of(i_field, int'(i_dc_max)) - 3);
    for (int k = 0; k < CNU_LAT_MAX; k++) begin
      cnu_live_r[k] <= k + 3 <= cnu_lat_of(i_field, int'(i_dc_max));
    end
  end

  assign ext_read_fire = cnu_sr_r[ext_tap_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cnu_sr_r <= '0;
      ext_wr_r <= '0;
      ext_rd_r <= '0;
    end else begin
      cnu_sr_r <= {cnu_sr_r[CNU_LAT_MAX-2:0], front_out_valid} & cnu_live_r;
      if (front_out_valid) ext_wr_r <= ext_wr_r + 1'b1;
      if (ext_read_fire) ext_rd_r <= ext_rd_r + 1'b1;
    end
  end

  // Fetch select
  logic select_valid_r;
  ctx_t select_ctx_r;

  always_ff @(posedge i_clk) begin
    if (select_fire) select_ctx_r <= meta_select.ctx;
  end

  // Each column's decision before the row, taken from the posterior the row reads, waits in a small
  // ring for the decision output. irb_dec compares it with the new one instead of reading its own
  // store per lane. From the fetch select to the decisions a row spends at most
  // L_row - FETCH_LAT - WRITE_LAT cycles (122 for GF(64) and 146 for GF(256)), so at most 7 rows wait.
  sym_t     [DC_MAX-1:0] old_dec_q   [OLD_DEPTH];
  old_ptr_t              old_wr_r;
  old_ptr_t              old_rd_r;
  logic     [   OLD_W:0] old_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      old_wr_r    <= '0;
      old_rd_r    <= '0;
      old_count_r <= '0;
    end else begin
      if (select_valid_r) old_wr_r <= old_wr_r + 1'b1;
      if (back_out_valid) old_rd_r <= old_rd_r + 1'b1;
      old_count_r <= old_count_r + (OLD_W + 1)'(select_valid_r) - (OLD_W + 1)'(back_out_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (select_valid_r) begin
      for (int lane = 0; lane < DC_MAX; lane++) begin
        old_dec_q[old_wr_r][lane] <=
            decision_of(front_post_r[lane].floor_val, front_post_r[lane].entry[0].sym, i_field);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= select_fire;
    end
  end

  // Edge reads
  // We register each lane's read enable and address a cycle ahead of read_fire, and a lane reads
  // only below the row's degree. The copies then differ, so synthesis keeps one per lane and no
  // single enable selects the address of every lane's macros. A lane at or above the degree keeps
  // its last read, which no stage uses.
  logic       [DC_MAX-1:0] read_next;
  logic       [DC_MAX-1:0] edge_rd_en_r;
  edge_addr_t [DC_MAX-1:0] edge_rd_addr_r;

  always_comb begin
    for (int lane = 0; lane < DC_MAX; lane++) begin
      read_next[lane] = issue_sr_r[FETCH_READ_OFS-2] && (DC_W'(lane) < meta_read.row.dc);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      edge_rd_en_r <= '0;
    end else begin
      edge_rd_en_r <= read_next;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < DC_MAX; lane++) begin
      if (read_next[lane]) edge_rd_addr_r[lane] <= edge_addr(meta_read.ctx, meta_read.slot);
    end
  end

  for (genvar lane = 0; lane < DC_MAX; lane++) begin : g_lane
    logic edge_write;

    // Old messages
    irb_ram_sp #(
        .DEPTH(EDGE_DEPTH),
        .WIDTH(LIST_W)
    ) u_edge_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (edge_rd_en_r[lane]),
        .i_rd_addr(edge_rd_addr_r[lane]),
        .o_rd_data(edge_rd_data[lane]),
        .i_wr_en  (edge_write),
        .i_wr_addr(edge_addr(wb2_meta_r.ctx, wb2_meta_r.slot)),
        .i_wr_data(wb2_msg_r[lane])
    );

    assign edge_write = wb2_valid_r && !i_wb_drop && (DC_W'(lane) < wb2_meta_r.row.dc);

    always_ff @(posedge i_clk) begin
      edge_q_r[lane] <= edge_rd_data[lane];
    end

    // Channel list generator
    irb_chan u_chan (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_flush  (i_flush),
        .i_valid  (i_prep_valid),
        .i_field  (i_field),
        .i_mod    (i_prep_mod),
        .i_samples(i_prep_samples[lane]),
        .i_par    (i_prep_par[lane]),
        .o_valid  (chan_valid[lane]),
        .o_list   (chan_list[lane]),
        .o_hd     (chan_hd[lane])
    );

    always_ff @(posedge i_clk) begin
      if (select_fire) begin
        front_post_r[lane] <= meta_select.first_touch[lane] ? chan_queue_r[0][lane] : i_post[lane];
        front_old_r[lane] <= meta_select.first_iter ? EMPTY_LIST : edge_q_r[lane];
        front_h_r[lane] <= meta_select.row.edges[lane].h;
      end
    end

    irb_vnu_front u_front (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_flush (i_flush),
        .i_valid (select_valid_r),
        .i_field (i_field),
        .i_post  (front_post_r[lane]),
        .i_old   (front_old_r[lane]),
        .i_h     (front_h_r[lane]),
        .i_offset(i_offset[select_ctx_r]),
        .o_valid (front_out_valid_lane[lane]),
        .o_trunc (front_trunc[lane]),
        .o_ext   (front_ext[lane])
    );

    // Full extrinsic ring
    irb_ram_sp #(
        .DEPTH(EXT_DEPTH),
        .WIDTH(LIST_W)
    ) u_ext_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (ext_read_fire),
        .i_rd_addr(ext_rd_r),
        .o_rd_data(ext_rd_data[lane]),
        .i_wr_en  (front_out_valid),
        .i_wr_addr(ext_wr_r),
        .i_wr_data(front_ext[lane])
    );

    irb_vnu_back u_back (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(cnu_out_valid),
        .i_field(i_field),
        .i_ext  (ext_rd_data[lane]),
        .i_msg  (cnu_lists[lane]),
        .i_hinv (meta_back.row.edges[lane].hinv),
        .o_valid(back_out_valid_lane[lane]),
        .o_post (back_post[lane]),
        .o_msg  (back_msg[lane]),
        .o_dec  (back_dec[lane])
    );
  end

  // Check node
  irb_cnu u_cnu (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_valid (front_out_valid),
      .i_field (i_field),
      .i_dc    (meta_cnu.row.dc),
      .i_dc_max(i_dc_max),
      .i_scale (i_scale[meta_cnu.ctx]),
      .i_lists (front_trunc),
      .o_valid (cnu_out_valid),
      .o_lists (cnu_lists)
  );

  // Write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wb1_valid_r <= 1'b0;
      wb2_valid_r <= 1'b0;
    end else begin
      wb1_valid_r <= back_out_valid;
      wb2_valid_r <= wb1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (back_out_valid) begin
      wb1_meta_r <= '{ctx: meta_wb.ctx, row: meta_wb.row, slot: meta_wb.slot};
      wb1_post_r <= back_post;
      wb1_msg_r  <= back_msg;
    end
    if (wb1_valid_r) begin
      wb2_meta_r <= wb1_meta_r;
      wb2_post_r <= wb1_post_r;
      wb2_msg_r  <= wb1_msg_r;
    end
  end

  assign o_dec_valid = back_out_valid;
  assign o_dec_ctx = meta_wb.ctx;
  assign o_dec_row = meta_wb.row;
  assign o_dec_cols = meta_wb.cols;
  assign o_dec_sym = back_dec;
  assign o_dec_old = old_dec_q[old_rd_r];

  assign o_wb_valid = wb2_valid_r;
  assign o_wb_ctx = wb2_meta_r.ctx;
  assign o_wb_row = wb2_meta_r.row;
  assign o_wb_post = wb2_post_r;

  // The hard decisions reach the decision store through the sample loader. Here they only serve the
  // check that a channel list's decision equals them.
  /* verilator lint_off UNUSEDSIGNAL */
  sym_t [DC_MAX-1:0] unused_chan_hd;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_chan_hd = chan_hd;

  // Occupancy of the extrinsic ring, for the checks below
  logic [EXT_W:0] ext_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ext_count_r <= '0;
    end else begin
      ext_count_r <= ext_count_r + (EXT_W + 1)'(front_out_valid) - (EXT_W + 1)'(ext_read_fire);
    end
  end

`ifndef SYNTHESIS
  // Rows in flight never exceed the ring
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_r < INFLIGHT_W'(META_DEPTH) || !i_issue_valid);

  // Lanes move in lockstep
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      front_out_valid_lane == {DC_MAX{front_out_valid}});
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      back_out_valid_lane == {DC_MAX{back_out_valid}});
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_valid == {DC_MAX{chan_valid[0]}});

  // Tags follow the generators
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_count_r < (TAG_W + 1)'(TAG_DEPTH) || !i_ann_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_pop |-> tag_count_r != '0);

  // Nothing of a flushed row leaves, and no list of a flushed announcement is queued
  irb_flush_check #(
      .UNIT   ("irb_pipe"),
      .LAT_MIN(l_row_of(FIELD_GF64, DC_MIN) - WRITE_LAT)
  ) u_flush_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_issue_valid || i_ann_valid),
      .i_out_valid(o_dec_valid || o_wb_valid)
  );

  irb_flush_check #(
      .UNIT   ("irb_pipe lists"),
      .LAT_MIN(CHAN_EXTRA)
  ) u_flush_list_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_in_valid (i_prep_valid),
      .i_out_valid(chan_push)
  );

  c_flush_first_iter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && chan_queue_valid_r != '0);

  c_flush_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && inflight_r >= INFLIGHT_W'(3));

  c_flush_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && o_wb_valid);

  c_flush_behind_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && (wb1_valid_r || o_dec_valid));

  // The previous decisions wait for their row's decision output
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      old_count_r < (OLD_W + 1)'(OLD_DEPTH) || !select_valid_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) back_out_valid |-> old_count_r != '0);

  // A channel list's decision is its hard decision, so a first touch carries the one the store holds
  for (genvar lane = 0; lane < DC_MAX; lane++) begin : g_chan_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_valid[lane] |-> decision_of(
        chan_list[lane].floor_val, chan_list[lane].entry[0].sym, i_field
    ) == chan_hd[lane]);
  end

  // Every first-iteration fetch finds its channel lists ready
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_pop |-> chan_queue_valid_r[0]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chan_pop |-> chan_queue_ctx_r[0] == meta_select.ctx);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chan_push && !chan_pop |-> !chan_queue_valid_r[1]);

  // The extrinsic read leads the check node output by the RAM latency
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(ext_tap_r) < CNU_LAT_MAX);
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ext_read_fire |-> ##2 cnu_out_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnu_out_valid |-> $past(
      ext_read_fire, 2
  ));

  // The tap moves only at a launch that waited for the pipeline to drain
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(ext_tap_r) |-> cnu_sr_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ext_count_r < (EXT_W + 1)'(EXT_DEPTH) || !front_out_valid);

  // Each lane's edge read is the row's read at read_fire, below the row's degree
  for (genvar lane = 0; lane < DC_MAX; lane++) begin : g_edge_read_checks
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        edge_rd_en_r[lane] == (read_fire && (DC_W'(lane) < meta_read.row.dc)));
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        edge_rd_en_r[lane] |-> edge_rd_addr_r[lane] == edge_addr(
        meta_read.ctx, meta_read.slot
    ));
  end

  // Issue spacing of at least T_row
  irb_trow_check #(
      .UNIT("irb_pipe")
  ) u_trow_check (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_flush),
      .i_valid(i_issue_valid),
      .i_field(i_field)
  );
`endif

endmodule
