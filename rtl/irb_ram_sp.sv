// Single-port RAM with a fixed read latency and a write buffer.
// Reads always take the array in the cycle they arrive and return RD_LAT cycles later.
// Writes queue in a small buffer that drains into the array on cycles without a read,
// and a read of an address still in the buffer (or written in the same cycle) returns
// the newest such data instead of the array's.
module irb_ram_sp #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned WBUF_DEPTH = 4,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [WIDTH-1:0] data_t;

  // Write buffer, entry 0 oldest
  logic  [WBUF_DEPTH-1:0] wbuf_valid_r;
  logic  [WBUF_DEPTH-1:0] wbuf_valid_nxt;
  addr_t                  wbuf_addr_r    [WBUF_DEPTH];
  addr_t                  wbuf_addr_nxt  [WBUF_DEPTH];
  data_t                  wbuf_data_r    [WBUF_DEPTH];
  data_t                  wbuf_data_nxt  [WBUF_DEPTH];

  logic                   drain_buffer;
  logic                   write_through;
  logic                   push;
  logic                   overflow;

  logic                   array_en;
  logic                   array_we;
  addr_t                  array_addr;
  data_t                  array_wr_data;
  data_t                  array_rd_data;

  logic                   fwd_hit;
  data_t                  fwd_data;
  logic                   rd_en_r;
  logic                   fwd_hit_r;
  data_t                  fwd_data_r;
  data_t                  rd_data_r;

  // Array port
  assign drain_buffer = !i_rd_en && wbuf_valid_r[0];
  assign write_through = !i_rd_en && !wbuf_valid_r[0] && i_wr_en;
  assign push = i_wr_en && !write_through;

  assign array_en = i_rd_en || drain_buffer || write_through;
  assign array_we = !i_rd_en;
  assign array_addr = i_rd_en ? i_rd_addr : (wbuf_valid_r[0] ? wbuf_addr_r[0] : i_wr_addr);
  assign array_wr_data = wbuf_valid_r[0] ? wbuf_data_r[0] : i_wr_data;

  irb_ram_array #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_array (
      .i_clk    (i_clk),
      .i_en     (array_en),
      .i_we     (array_we),
      .i_addr   (array_addr),
      .i_wr_data(array_wr_data),
      .o_rd_data(array_rd_data)
  );

  // Buffer pop and push
  always_comb begin
    wbuf_valid_nxt = wbuf_valid_r;
    wbuf_addr_nxt  = wbuf_addr_r;
    wbuf_data_nxt  = wbuf_data_r;

    if (drain_buffer) begin
      for (int i = 0; i < WBUF_DEPTH - 1; i++) begin
        wbuf_valid_nxt[i] = wbuf_valid_r[i+1];
        wbuf_addr_nxt[i]  = wbuf_addr_r[i+1];
        wbuf_data_nxt[i]  = wbuf_data_r[i+1];
      end
      wbuf_valid_nxt[WBUF_DEPTH-1] = 1'b0;
    end

    overflow = push && wbuf_valid_nxt[WBUF_DEPTH-1];
    for (int i = WBUF_DEPTH - 1; i >= 0; i--) begin
      if (push && !wbuf_valid_nxt[i] && (i == 0 || wbuf_valid_nxt[i-1])) begin
        wbuf_valid_nxt[i] = 1'b1;
        wbuf_addr_nxt[i]  = i_wr_addr;
        wbuf_data_nxt[i]  = i_wr_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wbuf_valid_r <= '0;
    else wbuf_valid_r <= wbuf_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    wbuf_addr_r <= wbuf_addr_nxt;
    wbuf_data_r <= wbuf_data_nxt;
  end

  // Forwarding, newest match last
  always_comb begin
    fwd_hit  = 1'b0;
    fwd_data = wbuf_data_r[0];
    for (int i = 0; i < WBUF_DEPTH; i++) begin
      if (wbuf_valid_r[i] && wbuf_addr_r[i] == i_rd_addr) begin
        fwd_hit  = 1'b1;
        fwd_data = wbuf_data_r[i];
      end
    end
    if (i_wr_en && i_wr_addr == i_rd_addr) begin
      fwd_hit  = 1'b1;
      fwd_data = i_wr_data;
    end
  end

  // Read pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r   <= 1'b0;
      fwd_hit_r <= 1'b0;
    end else begin
      rd_en_r   <= i_rd_en;
      fwd_hit_r <= i_rd_en && fwd_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) fwd_data_r <= fwd_data;
    if (rd_en_r) rd_data_r <= fwd_hit_r ? fwd_data_r : array_rd_data;
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  a_wbuf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !overflow)
  else $error("irb_ram_sp: write buffer overflow");

  a_array_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) array_en && array_we |-> !i_rd_en);

  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> 32'(i_rd_addr) < DEPTH);

  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> 32'(i_wr_addr) < DEPTH);
`endif

endmodule
