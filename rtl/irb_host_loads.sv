// Pending table loads, from the BULK_LOAD write to the load's completion record
//
// Each BULK_LOAD write takes the next entry with its slot, ring index and sequence number. The bulk fetch marks
// the entry fetched when it requests that ring index, the load engine or a refused descriptor marks it done, and
// retirement frees the oldest entry. Both rings compare their jobs' sequence numbers with these entries.
module irb_host_loads
  import irb_pkg::*;
  import irb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_cfg,
    input logic      i_db_load,
    input slot_t     i_db_slot,
    input ring_idx_t i_db_index,
    input seq_t      i_db_seq,

    input  logic      i_fetch_fire,
    input  ring_idx_t i_fetch_idx,
    output logic      o_fetch_hit,
    output load_id_t  o_fetch_id,

    input logic [LOADS_MAX-1:0] i_done_set,
    input logic                 i_retired,

    output logic  [ LOADS_MAX-1:0] o_valid,
    output logic  [ LOADS_MAX-1:0] o_done,
    output slot_t [ LOADS_MAX-1:0] o_slot,
    output seq_t  [ LOADS_MAX-1:0] o_seq,
    output logic  [LOAD_CNT_W-1:0] o_count
);

  logic [LOADS_MAX-1:0] valid_r;
  logic [LOADS_MAX-1:0] fetched_r;
  logic [LOADS_MAX-1:0] done_r;
  slot_t [LOADS_MAX-1:0] slot_r;
  ring_idx_t [LOADS_MAX-1:0] index_r;
  seq_t [LOADS_MAX-1:0] seq_r;
  load_id_t wr_r;
  load_id_t rd_r;
  load_id_t fetch_r;
  logic [LOAD_CNT_W-1:0] cnt_r;

  assign o_fetch_hit = valid_r[fetch_r] && !fetched_r[fetch_r] && (index_r[fetch_r] == i_fetch_idx);
  assign o_fetch_id = fetch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      fetched_r <= '0;
      done_r <= '0;
      wr_r <= '0;
      rd_r <= '0;
      fetch_r <= '0;
      cnt_r <= '0;
    end else if (i_cfg) begin
      // Configuration is refused while busy, so only unfetched loads are dropped here
      valid_r <= '0;
      fetched_r <= '0;
      done_r <= '0;
      wr_r <= '0;
      rd_r <= '0;
      fetch_r <= '0;
      cnt_r <= '0;
    end else begin
      done_r <= done_r | i_done_set;
      if (i_db_load) begin
        valid_r[wr_r] <= 1'b1;
        fetched_r[wr_r] <= 1'b0;
        done_r[wr_r] <= 1'b0;
        wr_r <= wr_r + 1'b1;
      end
      if (i_fetch_fire && o_fetch_hit) begin
        fetched_r[fetch_r] <= 1'b1;
        fetch_r <= fetch_r + 1'b1;
      end
      if (i_retired) begin
        valid_r[rd_r] <= 1'b0;
        rd_r <= rd_r + 1'b1;
      end
      cnt_r <= cnt_r + LOAD_CNT_W'(i_db_load) - LOAD_CNT_W'(i_retired);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_db_load) begin
      slot_r[wr_r]  <= i_db_slot;
      index_r[wr_r] <= i_db_index;
      seq_r[wr_r]   <= i_db_seq;
    end
  end

  assign o_valid = valid_r;
  assign o_done  = done_r;
  assign o_slot  = slot_r;
  assign o_seq   = seq_r;
  assign o_count = cnt_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_db_load |-> (cnt_r != LOAD_CNT_W'(LOADS_MAX)));

  a_retire_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retired |-> valid_r[rd_r] && done_r[rd_r]);

  a_done_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_done_set & ~valid_r) == '0);
`endif

endmodule
