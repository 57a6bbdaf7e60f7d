// MMIO write address decode

module odr_mmio_decode
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Only the window fields, the secondary bus and the error mode matter to writes.
    // verilator lint_off UNUSEDSIGNAL
    input port_cfg_t port_cfg[NUM_PORTS],
    input glb_cfg_t glb_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_PORTS-1:0] contained,

    // Host write address
    input  logic [ AXI_ID_W-1:0] aw_id,
    input  logic [   ADDR_W-1:0] aw_addr,
    input  logic [AXI_LEN_W-1:0] aw_len,
    input  logic [          2:0] aw_size,
    input  logic [          1:0] aw_burst,
    // Only the bufferable bit is used.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [          3:0] aw_cache,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 aw_valid,
    output logic                 aw_ready,

    // Response slot allocation at the AW handshake
    output logic                              alloc_valid,
    output logic [AXI_ID_W-1:0]               alloc_id,
    input  logic [ AXI_IDS-1:0]               alloc_full,
    input  logic [ AXI_IDS-1:0][B_SLOT_W-1:0] alloc_slot,

    // Response of the decoded write
    output logic                resp_valid,
    output logic [AXI_ID_W-1:0] resp_id,
    output logic [B_SLOT_W-1:0] resp_slot,
    output logic [         1:0] resp_code,
    output logic                resp_barrier,
    output logic [  PORT_W-1:0] resp_port,

    // Command to the W path
    output logic                 cmd_valid,
    input  logic                 cmd_ready,
    output logic    [PORT_W-1:0] cmd_port,
    output wr_cmd_t              cmd
);

  localparam int AW_W = AXI_ID_W + B_SLOT_W + ADDR_W + AXI_LEN_W + 3 + 2 + 1;
  localparam int CMD_COUNT_W = $clog2(CMD_DEPTH + 1);

  // Address skid
  logic                       a0_valid;
  logic                       a0_go;
  logic                       aw_open;
  logic                       aw_space;
  logic    [    B_SLOT_W-1:0] a0_slot;
  logic    [    AXI_ID_W-1:0] a0_id;
  logic    [      ADDR_W-1:0] a0_addr;
  logic    [   AXI_LEN_W-1:0] a0_len;
  logic    [             2:0] a0_size;
  logic    [             1:0] a0_burst;
  logic                       a0_bufferable;
  logic                       a0_burst_ok;

  // Stage 1 registers
  logic                       a1_valid;
  logic    [    AXI_ID_W-1:0] a1_id;
  logic    [    B_SLOT_W-1:0] a1_slot;
  logic    [      ADDR_W-1:0] a1_addr;
  logic    [   AXI_LEN_W-1:0] a1_len;
  logic    [             2:0] a1_size;
  logic                       a1_barrier;
  logic                       a1_burst_ok;

  // Stage 2 select
  logic                       sel_hit;
  logic                       sel_mem;
  logic                       sel_contained;
  logic    [      PORT_W-1:0] sel_port;
  logic    [      PAGE_W-1:0] sel_page;
  logic    [            15:0] sel_bdf;
  logic                       sel_combine;
  logic                       sel_db_hit;
  logic    [   DB_PAGE_W-1:0] sel_db_page;
  logic    [  DB_LIMIT_W-1:0] sel_db_limit;
  logic    [DB_SHIFT_MAX-1:0] sel_db_align;
  logic    [  DB_SHIFT_W-1:0] sel_db_shift;
  wr_cmd_t                    cmd_in;
  logic    [ CMD_COUNT_W-1:0] cmd_count;

  // Take an AW only while its ID has a free response slot
  // AWREADY is a flop, so it is decided a cycle ahead. An AW that is waiting stays stable, so
  // its own ID is checked. Otherwise the next AW is unknown, and AWREADY stays low while any
  // ID will hold four writes.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 1'b0;
    end else if (aw_valid && !aw_ready) begin
      aw_open <= !alloc_full[aw_id];
    end else begin
      aw_open <= alloc_full == '0;
    end
  end

  assign aw_ready = aw_space && aw_open;
  assign alloc_valid = aw_valid && aw_ready;
  assign alloc_id = aw_id;

  // Register the address channel
  odr_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_valid && aw_open),
      .in_ready (aw_space),
      .in_data  ({aw_id, alloc_slot[aw_id], aw_addr, aw_len, aw_size, aw_burst, aw_cache[0]}),
      .out_valid(a0_valid),
      .out_ready(a0_go),
      .out_data ({a0_id, a0_slot, a0_addr, a0_len, a0_size, a0_burst, a0_bufferable})
  );

  // Hold the write while the command queue is full
  assign a0_go = a0_valid && ((cmd_count + CMD_COUNT_W'(a1_valid)) < CMD_COUNT_W'(CMD_DEPTH));
  assign a0_burst_ok = (a0_burst == AXI_BURST_INCR) && (a0_size <= 3'(BEAT_OFF_W));

  // Compare against every window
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
      .page         (sel_page),
      .bdf          (sel_bdf),
      .combine      (sel_combine),
      .db_hit       (sel_db_hit),
      .db_page      (sel_db_page),
      .db_limit     (sel_db_limit),
      .db_align     (sel_db_align),
      .db_shift     (sel_db_shift)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a1_valid <= 1'b0;
    end else begin
      a1_valid <= a0_go;
    end
  end

  always_ff @(posedge clk) begin
    if (a0_go) begin
      a1_id       <= a0_id;
      a1_slot     <= a0_slot;
      a1_addr     <= a0_addr;
      a1_len      <= a0_len;
      a1_size     <= a0_size;
      a1_barrier  <= !a0_bufferable;
      a1_burst_ok <= a0_burst_ok;
    end
  end

  // Send nothing to a contained port, and configuration writes only to device 0
  always_comb begin
    cmd_in.forward = sel_mem && a1_burst_ok && !sel_contained;
    cmd_in.cfg = sel_hit && !sel_mem && a1_burst_ok && !sel_contained && (a1_len == '0) &&
        (a1_addr[19:15] == '0);
    cmd_in.bdf = sel_bdf;
    cmd_in.page = sel_page;
    cmd_in.offset = a1_addr[PAGE_OFF_W-1:0];
    cmd_in.size = a1_size;
    cmd_in.len = a1_len;
    cmd_in.barrier = cmd_in.forward && a1_barrier;
    cmd_in.id = a1_id;
    cmd_in.slot = a1_slot;
    cmd_in.combine = sel_combine;
    cmd_in.db_hit = sel_db_hit;
    cmd_in.db_page = sel_db_page;
    cmd_in.db_limit = sel_db_limit;
    cmd_in.db_align = sel_db_align;
    cmd_in.db_shift = sel_db_shift;
  end

  // Response code, fixed at decode
  assign resp_valid   = a1_valid;
  assign resp_id      = a1_id;
  assign resp_slot    = a1_slot;
  assign resp_barrier = cmd_in.barrier;
  assign resp_port    = sel_port;

  always_comb begin
    if (!sel_hit) begin
      resp_code = AXI_DECERR;
    end else if (cmd_in.forward || glb_cfg.err_all_ones) begin
      resp_code = AXI_OKAY;
    end else begin
      resp_code = AXI_SLVERR;
    end
  end

  // Queue commands for the W path, space reserved at a0_go
  odr_fifo #(
      .WIDTH(PORT_W + $bits(wr_cmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (a1_valid),
      // Space is reserved before the push, so in_ready is never low here.
      // verilator lint_off PINCONNECTEMPTY
      .in_ready (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data  ({sel_port, cmd_in}),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data ({cmd_port, cmd}),
      .count    (cmd_count)
  );

endmodule
