// Memory port widths, client port numbering and request types of irb_dma
package irb_dma_pkg;

  // AXI4 manager
  localparam int unsigned DMA_ADDR_W = 32;
  localparam int unsigned DMA_DATA_W = 128;
  localparam int unsigned DMA_BYTES = DMA_DATA_W / 8;
  localparam int unsigned DMA_OFS_W = $clog2(DMA_BYTES);
  localparam int unsigned DMA_CNT_W = DMA_OFS_W + 1;
  localparam int unsigned DMA_ID_W = 4;
  localparam int unsigned DMA_LEN_W = 20;
  localparam int unsigned DMA_TAG_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_RESP_W = 2;

  // Bursts are INCR of at most 16 beats inside one 4 KB page
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned BURST_W = $clog2(BURST_MAX);
  localparam int unsigned PAGE_BEATS = 4096 / DMA_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);

  // Beat address and beat counts of one request
  localparam int unsigned BEAT_ADDR_W = DMA_ADDR_W - DMA_OFS_W;
  localparam int unsigned BEATS_W = DMA_LEN_W - DMA_OFS_W + 1;

  localparam logic [2:0] AXI_SIZE_16B = 3'b100;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // Read clients
  typedef enum logic [2:0] {
    RD_DESC     = 3'd0,
    RD_CODE     = 3'd1,
    RD_HARQ     = 3'd2,
    RD_ENC      = 3'd3,
    RD_URG_DESC = 3'd4,
    RD_URG_HARQ = 3'd5
  } rd_port_e;

  localparam int unsigned RD_PORTS = 6;
  localparam int unsigned RD_PORT_W = 3;
  localparam int unsigned RD_IDS = 5;
  localparam int unsigned RD_ID_URGENT = 4;

  // Reads in flight: one buffer slot each, the last one kept for the urgent ID
  localparam int unsigned RD_SLOTS = 8;
  localparam int unsigned RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned RD_SLOTS_BULK = RD_SLOTS - 1;

  // Write clients
  typedef enum logic [2:0] {
    WR_URG_OUT  = 3'd0,
    WR_URG_HARQ = 3'd1,
    WR_CPL      = 3'd2,
    WR_OUT      = 3'd3,
    WR_HARQ     = 3'd4,
    WR_ENC      = 3'd5
  } wr_port_e;

  localparam int unsigned WR_PORTS = 6;
  localparam int unsigned WR_PORT_W = 3;
  localparam int unsigned WR_QUEUES = 2;
  localparam int unsigned WR_BUF_DEPTH = 32;
  localparam int unsigned WR_BURSTS_OPEN = 8;

  typedef enum logic {
    QUEUE_BULK   = 1'b0,
    QUEUE_URGENT = 1'b1
  } wr_queue_e;

  typedef logic [DMA_ADDR_W-1:0] dma_addr_t;
  typedef logic [DMA_LEN_W-1:0] dma_len_t;
  typedef logic [DMA_TAG_W-1:0] dma_tag_t;
  typedef logic [DMA_DATA_W-1:0] dma_data_t;
  typedef logic [DMA_BYTES-1:0] dma_strb_t;
  typedef logic [DMA_OFS_W-1:0] dma_ofs_t;
  typedef logic [DMA_CNT_W-1:0] dma_cnt_t;
  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;
  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [BURST_W-1:0] burst_len_t;

  // One client request, a byte buffer anywhere in memory
  typedef struct packed {
    dma_addr_t addr;
    dma_len_t  len;
    dma_tag_t  tag;
  } dma_req_t;

  // One realigned read beat on a client port
  typedef struct packed {
    dma_data_t data;
    dma_cnt_t  bytes;
    logic      last;
    logic      err;
    dma_tag_t  tag;
  } dma_rd_beat_t;

  function automatic logic [DMA_ID_W-1:0] rd_port_id(int unsigned port);
    return (port >= RD_ID_URGENT) ? DMA_ID_W'(RD_ID_URGENT) : DMA_ID_W'(port);
  endfunction

  function automatic wr_queue_e wr_port_queue(int unsigned port);
    return (port < WR_OUT) ? QUEUE_URGENT : QUEUE_BULK;
  endfunction

  // Beats of the next burst: the rest of the request, cut at 16 beats and at the page end
  function automatic logic [BURST_W:0] next_burst_beats(logic [PAGE_W-1:0] page_beat, beats_t left);
    logic [ PAGE_W:0] to_page;
    logic [BURST_W:0] beats;
    to_page = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(page_beat);
    beats   = (BURST_W + 1)'(BURST_MAX);
    if (to_page < (PAGE_W + 1)'(beats)) beats = (BURST_W + 1)'(to_page);
    if (left < BEATS_W'(beats)) beats = (BURST_W + 1)'(left);
    return beats;
  endfunction

endpackage
