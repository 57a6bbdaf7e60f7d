// MMIO read segmenter and request queues

module odr_mmio_rseg
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int NPQ_COUNT_W = $clog2(NPQ_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Forwarded read
    input  logic                      rd_valid,
    output logic                      rd_ready,
    input  np_kind_e                  rd_kind,
    input  logic     [    PORT_W-1:0] rd_port,
    input  logic     [    PAGE_W-1:0] rd_page,
    input  logic     [PAGE_OFF_W-1:0] rd_start,
    input  logic     [PAGE_OFF_W-1:0] rd_end,
    input  logic     [           2:0] rd_size,
    input  logic     [  AXI_ID_W-1:0] rd_id,
    input  logic     [          15:0] rd_bdf,
    input  logic     [           3:0] rd_first_be,

    // Configuration write
    input  logic                 cw_valid,
    output logic                 cw_ready,
    input  logic    [PORT_W-1:0] cw_port,
    input  np_req_t              cw_req,

    // Requests to the ports
    output logic    [NUM_PORTS-1:0]                  np_valid,
    input  logic    [NUM_PORTS-1:0]                  np_ready,
    output np_req_t [NUM_PORTS-1:0]                  np_req,
    output logic    [NUM_PORTS-1:0][NPQ_COUNT_W-1:0] queue_count
);

  // Read being split
  logic                      seg_valid;
  np_kind_e                  seg_kind;
  logic     [    PORT_W-1:0] seg_port;
  logic     [    PAGE_W-1:0] seg_page;
  logic     [PAGE_OFF_W-1:0] seg_cur;
  logic     [PAGE_OFF_W-1:0] seg_end_read;
  logic     [           2:0] seg_size;
  logic     [  AXI_ID_W-1:0] seg_id;
  logic     [          15:0] seg_bdf;
  logic     [           3:0] seg_cfg_be;

  // Segment at the head
  logic                      seg_final;
  logic     [ SEG_OFF_W-1:0] seg_last;
  logic     [  NP_LEN_W-1:0] seg_len;
  logic     [           3:0] seg_first_be;
  logic     [           3:0] seg_last_be;
  logic     [ SEG_OFF_W-1:0] seg_beats_m1;
  np_req_t                   seg_req;
  logic                      seg_push;

  // Queue inputs
  logic     [ NUM_PORTS-1:0] queue_room;
  logic     [ NUM_PORTS-1:0] queue_push;
  np_req_t                   queue_in     [NUM_PORTS];
  logic                      cw_push;

  // Find where the head segment ends
  assign seg_final = (seg_kind != NP_MRD) ||
      (seg_end_read[PAGE_OFF_W-1:SEG_OFF_W] == seg_cur[PAGE_OFF_W-1:SEG_OFF_W]);
  assign seg_last = seg_final ? seg_end_read[SEG_OFF_W-1:0] : '1;
  assign seg_len = NP_LEN_W'(seg_last[SEG_OFF_W-1:2] - seg_cur[SEG_OFF_W-1:2]) + 1'b1;
  assign seg_beats_m1 = (seg_last >> seg_size) - (seg_cur[SEG_OFF_W-1:0] >> seg_size);

  // Set byte enables of the first and last DW
  always_comb begin
    logic [3:0] head;
    logic [3:0] tail;

    head = 4'hf << seg_cur[1:0];
    tail = 4'hf >> (2'd3 - seg_last[1:0]);
    if (seg_len == NP_LEN_W'(1)) begin
      seg_first_be = head & tail;
      seg_last_be  = '0;
    end else begin
      seg_first_be = head;
      seg_last_be  = tail;
    end
  end

  // Build the request
  always_comb begin
    seg_req             = '0;
    seg_req.kind        = seg_kind;
    seg_req.id          = seg_id;
    seg_req.shape.addr  = seg_cur[SEG_OFF_W-1:0];
    seg_req.shape.size  = seg_size;
    seg_req.shape.rlast = seg_final;
    if (seg_kind == NP_MRD) begin
      seg_req.addr           = {seg_page, seg_cur[PAGE_OFF_W-1:2]};
      seg_req.len            = seg_len;
      seg_req.first_be       = seg_first_be;
      seg_req.last_be        = seg_last_be;
      seg_req.shape.beats_m1 = seg_beats_m1;
    end else begin
      seg_req.addr     = (ADDR_W - 2)'(seg_cur[PAGE_OFF_W-1:2]);
      seg_req.bdf      = seg_bdf;
      seg_req.len      = NP_LEN_W'(1);
      seg_req.first_be = seg_cfg_be;
    end
  end

  // Give a waiting configuration write its port first
  assign cw_ready = queue_room[cw_port];
  assign cw_push  = cw_valid && cw_ready;
  assign seg_push = seg_valid && queue_room[seg_port] && !(cw_valid && (cw_port == seg_port));
  assign rd_ready = !seg_valid || (seg_push && seg_final);

  // Step through the 256-byte blocks of the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_valid <= 1'b0;
    end else if (rd_ready) begin
      seg_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid && rd_ready) begin
      seg_kind     <= rd_kind;
      seg_port     <= rd_port;
      seg_page     <= rd_page;
      seg_cur      <= rd_start;
      seg_end_read <= rd_end;
      seg_size     <= rd_size;
      seg_id       <= rd_id;
      seg_bdf      <= rd_bdf;
      seg_cfg_be   <= rd_first_be;
    end else if (seg_push) begin
      seg_cur <= {seg_cur[PAGE_OFF_W-1:SEG_OFF_W] + 1'b1, SEG_OFF_W'(0)};
    end
  end

  // Queue requests per port, so a port out of tags holds only its own reads
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    assign queue_push[p] = (cw_push && (cw_port == PORT_W'(p))) ||
        (seg_push && (seg_port == PORT_W'(p)));
    assign queue_in[p] = (cw_valid && (cw_port == PORT_W'(p))) ? cw_req : seg_req;

    odr_fifo #(
        .WIDTH($bits(np_req_t)),
        .DEPTH(NPQ_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (queue_push[p]),
        .in_ready (queue_room[p]),
        .in_data  (queue_in[p]),
        .out_valid(np_valid[p]),
        .out_ready(np_ready[p]),
        .out_data (np_req[p]),
        .count    (queue_count[p])
    );
  end

endmodule
