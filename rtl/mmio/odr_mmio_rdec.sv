// MMIO read address decode

module odr_mmio_rdec
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Only the window fields, the secondary bus and the error mode matter to reads.
    // verilator lint_off UNUSEDSIGNAL
    input port_cfg_t port_cfg[NUM_PORTS],
    input glb_cfg_t glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_PORTS-1:0] contained,

    // Host read address
    input  logic [ AXI_ID_W-1:0] ar_id,
    input  logic [   ADDR_W-1:0] ar_addr,
    input  logic [AXI_LEN_W-1:0] ar_len,
    input  logic [          2:0] ar_size,
    input  logic [          1:0] ar_burst,
    input  logic                 ar_valid,
    output logic                 ar_ready,

    // Host read data handshake
    input logic [AXI_ID_W-1:0] r_id,
    input logic                r_last,
    input logic                r_valid,
    input logic                r_ready,

    // Read order entry
    output logic                 ord_valid,
    input  logic                 ord_ready,
    output logic [ AXI_ID_W-1:0] ord_id,
    output logic                 ord_local,
    output logic [   PORT_W-1:0] ord_port,
    output logic [AXI_LEN_W-1:0] ord_len,
    output logic [          1:0] ord_resp,
    output logic                 ord_ones,

    // Forwarded read to the segmenter
    output logic                      rd_valid,
    input  logic                      rd_ready,
    output np_kind_e                  rd_kind,
    output logic     [    PORT_W-1:0] rd_port,
    output logic     [    PAGE_W-1:0] rd_page,
    output logic     [PAGE_OFF_W-1:0] rd_start,
    output logic     [PAGE_OFF_W-1:0] rd_end,
    output logic     [           2:0] rd_size,
    output logic     [  AXI_ID_W-1:0] rd_id,
    output logic     [          15:0] rd_bdf,
    output logic     [           3:0] rd_first_be,

    // Reads of each port from their decode to their last R handshake
    output logic [NUM_PORTS-1:0] port_busy
);

  localparam int AR_W = AXI_ID_W + ADDR_W + AXI_LEN_W + 3 + 2;
  localparam int END_W = PAGE_OFF_W + 2;
  localparam int READS_PER_ID = 8;
  localparam int HELD_W = $clog2(READS_PER_ID + 1);
  localparam int ORDER_PTR_W = $clog2(READS_PER_ID);

  // Reads held per ID
  logic                                ar_open;
  logic                                ar_space;
  logic                                ar_fire;
  logic                                r_done;
  logic [AXI_IDS-1:0][     HELD_W-1:0] reads_held;
  logic [AXI_IDS-1:0][     HELD_W-1:0] reads_next;
  logic [AXI_IDS-1:0]                  reads_full;

  // Slice output
  logic                  a0_valid;
  logic                  a0_go;
  logic [  AXI_ID_W-1:0] a0_id;
  logic [    ADDR_W-1:0] a0_addr;
  logic [ AXI_LEN_W-1:0] a0_len;
  logic [           2:0] a0_size;
  logic [           1:0] a0_burst;

  // Stage 1 shape
  logic [PAGE_OFF_W-1:0] size_mask;
  logic [     END_W-1:0] end_sum;
  logic [PAGE_OFF_W-1:0] end_offset;
  logic [PAGE_OFF_W-1:0] last_byte;
  logic [           3:0] dw_be;

  // Stage 1 registers
  logic                  a1_valid;
  logic                  a1_go;
  logic [  AXI_ID_W-1:0] a1_id;
  logic [    ADDR_W-1:0] a1_addr;
  logic [ AXI_LEN_W-1:0] a1_len;
  logic [           2:0] a1_size;
  logic [PAGE_OFF_W-1:0] a1_end;
  logic                  a1_burst_ok;
  logic                  a1_cfg_shape;
  logic [           3:0] a1_dw_be;

  // Stage 2 select
  logic                  sel_hit;
  logic                  sel_mem;
  logic                  sel_contained;
  logic [    PORT_W-1:0] sel_port;
  logic                  forward;
  logic [           1:0] err_resp;

  // Port of every read per ID, in AR order
  logic [     PORT_W-1:0]                   order_port   [AXI_IDS][READS_PER_ID];
  logic                                     order_counted[AXI_IDS][READS_PER_ID];
  logic [    AXI_IDS-1:0][ ORDER_PTR_W-1:0] order_wr;
  logic [    AXI_IDS-1:0][ ORDER_PTR_W-1:0] order_rd;
  logic [     PORT_W-1:0]                   done_port;
  logic                                     done_counted;

  // Count every read from its AR to its last R beat
  assign ar_fire = ar_valid && ar_ready;
  assign r_done  = r_valid && r_ready && r_last;

  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      reads_next[i] = reads_held[i] + HELD_W'(ar_fire && (ar_id == AXI_ID_W'(i))) -
          HELD_W'(r_done && (r_id == AXI_ID_W'(i)));
      reads_full[i] = reads_next[i] == HELD_W'(READS_PER_ID);
    end
  end

  // Close AR for every ID while any ID holds eight reads
  // ARREADY comes from flops, so the counts of the next cycle decide it a cycle ahead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_held <= '0;
      ar_open    <= 1'b0;
    end else begin
      reads_held <= reads_next;
      ar_open    <= reads_full == '0;
    end
  end

  assign ar_ready = ar_space && ar_open;

  // Register the address channel
  odr_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_valid && ar_open),
      .in_ready (ar_space),
      .in_data  ({ar_id, ar_addr, ar_len, ar_size, ar_burst}),
      .out_valid(a0_valid),
      .out_ready(a0_go),
      .out_data ({a0_id, a0_addr, a0_len, a0_size, a0_burst})
  );

  assign a0_go = a0_valid && (!a1_valid || a1_go);

  // Compare against every window
  // Doorbells matter only to writes, so the doorbell and combining outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  odr_mmio_window #(
      .NUM_PORTS(NUM_PORTS)
  ) u_window (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_cfg     (port_cfg),
      .contained    (contained),
      .load         (a0_go),
      .addr_page    (a0_addr[ADDR_W-1:PAGE_OFF_W]),
      .held_page    (a1_addr[ADDR_W-1:PAGE_OFF_W]),
      .hit          (sel_hit),
      .hit_mem      (sel_mem),
      .hit_contained(sel_contained),
      .port         (sel_port),
      .page         (rd_page),
      .bdf          (rd_bdf),
      .combine      (),
      .db_hit       (),
      .db_page      (),
      .db_limit     (),
      .db_align     (),
      .db_shift     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Find the last byte of the burst and of the first beat
  // A burst that would run past its 4 KB page is illegal AXI, so the end is clamped to keep the
  // segmenter inside the page.
  assign size_mask = (PAGE_OFF_W'(1) << a0_size) - 1'b1;
  assign end_sum = END_W'(a0_addr[PAGE_OFF_W-1:0] | size_mask) + (END_W'(a0_len) << a0_size);
  assign end_offset = (end_sum[END_W-1:PAGE_OFF_W] != '0) ? '1 : end_sum[PAGE_OFF_W-1:0];
  assign last_byte = a0_addr[PAGE_OFF_W-1:0] | size_mask;

  // Enable the bytes of a one-DW access
  always_comb begin
    for (int b = 0; b < 4; b++) begin
      dw_be[b] = (2'(b) >= a0_addr[1:0]) && (2'(b) <= last_byte[1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
    end else if (a0_go) begin
      a1_valid <= 1'b1;
    end else if (a1_go) begin
      a1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (a0_go) begin
      a1_id        <= a0_id;
      a1_addr      <= a0_addr;
      a1_len       <= a0_len;
      a1_size      <= a0_size;
      a1_end       <= end_offset;
      a1_burst_ok  <= (a0_burst == AXI_BURST_INCR) && (a0_size <= 3'(BEAT_OFF_W));
      a1_cfg_shape <= (a0_len == '0) && (last_byte[PAGE_OFF_W-1:2] == a0_addr[PAGE_OFF_W-1:2]);
      a1_dw_be     <= dw_be;
    end
  end

  // Forward a legal read to a port that is not contained
  // Configuration reads go only to device 0, the one device below a root port.
  assign forward = sel_hit && a1_burst_ok && !sel_contained &&
      (sel_mem || (a1_cfg_shape && (a1_addr[19:15] == '0)));
  assign err_resp = glb_cfg.err_all_ones ? AXI_OKAY : AXI_SLVERR;

  // Hand over the read once both the order entry and the segmenter have room
  assign a1_go = a1_valid && (!ord_valid || ord_ready) && (!forward || rd_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ord_valid <= 1'b0;
    end else if (a1_go) begin
      ord_valid <= 1'b1;
    end else if (ord_ready) begin
      ord_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_go) begin
      ord_id    <= a1_id;
      ord_local <= !forward;
      ord_port  <= sel_port;
      ord_len   <= a1_len;
      if (!sel_hit) begin
        ord_resp <= AXI_DECERR;
        ord_ones <= 1'b0;
      end else if (forward) begin
        ord_resp <= AXI_OKAY;
        ord_ones <= 1'b0;
      end else begin
        ord_resp <= err_resp;
        ord_ones <= glb_cfg.err_all_ones;
      end
    end
  end

  // Read to the segmenter
  assign rd_valid    = a1_valid && forward && (!ord_valid || ord_ready);
  assign rd_kind     = sel_mem ? NP_MRD : NP_CFGRD;
  assign rd_port     = sel_port;
  assign rd_start    = a1_addr[PAGE_OFF_W-1:0];
  assign rd_end      = a1_end;
  assign rd_size     = a1_size;
  assign rd_id       = a1_id;
  assign rd_first_be = a1_dw_be;

  // Record the port of every read as it leaves the decode
  // Reads of one ID return in AR order, so the oldest entry of the ID names the port of each
  // last R beat. A read that hit no window belongs to no port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_wr <= '0;
      order_rd <= '0;
    end else begin
      if (a1_go) begin
        order_wr[a1_id] <= order_wr[a1_id] + 1'b1;
      end
      if (r_done) begin
        order_rd[r_id] <= order_rd[r_id] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a1_go) begin
      order_port[a1_id][order_wr[a1_id]]    <= sel_port;
      order_counted[a1_id][order_wr[a1_id]] <= sel_hit;
    end
  end

  assign done_port    = order_port[r_id][order_rd[r_id]];
  assign done_counted = order_counted[r_id][order_rd[r_id]];

  // Count the reads of each port from decode to the last R beat
  odr_mmio_count #(
      .NUM_PORTS(NUM_PORTS),
      .MAX_COUNT(AXI_IDS * READS_PER_ID)
  ) u_port_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_valid(a1_valid && sel_hit),
      .decode_done (a1_go && sel_hit),
      .decode_port (sel_port),
      .retire_valid(r_done && done_counted),
      .retire_port (done_port),
      .port_busy   (port_busy)
  );

endmodule
