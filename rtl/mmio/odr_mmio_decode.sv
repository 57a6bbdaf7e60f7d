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
    output logic                    cmd_valid,
    input  logic                    cmd_ready,
    output logic                    cmd_forward,
    output logic                    cmd_cfg,
    output logic [            15:0] cmd_bdf,
    output logic [      PORT_W-1:0] cmd_port,
    output logic [      PAGE_W-1:0] cmd_page,
    output logic [  PAGE_OFF_W-1:0] cmd_offset,
    output logic [             2:0] cmd_size,
    output logic [   AXI_LEN_W-1:0] cmd_len,
    output logic                    cmd_combine,
    output logic                    cmd_barrier,
    output logic [    AXI_ID_W-1:0] cmd_id,
    output logic [    B_SLOT_W-1:0] cmd_slot,
    output logic                    cmd_db_hit,
    output logic [   DB_PAGE_W-1:0] cmd_db_page,
    output logic [  DB_LIMIT_W-1:0] cmd_db_limit,
    output logic [DB_SHIFT_MAX-1:0] cmd_db_align,
    output logic [  DB_SHIFT_W-1:0] cmd_db_shift
);

  localparam int AW_W = AXI_ID_W + B_SLOT_W + ADDR_W + AXI_LEN_W + 3 + 2 + 1;
  localparam int CMD_COUNT_W = $clog2(CMD_DEPTH + 1);
  localparam int DB_HI = PAGE_OFF_W + DB_PAGE_W;

  typedef struct packed {
    logic                    forward;
    logic                    cfg;
    logic [15:0]             bdf;
    logic [PORT_W-1:0]       port;
    logic [PAGE_W-1:0]       page;
    logic [PAGE_OFF_W-1:0]   offset;
    logic [2:0]              size;
    logic [AXI_LEN_W-1:0]    len;
    logic                    combine;
    logic                    barrier;
    logic [AXI_ID_W-1:0]     id;
    logic [B_SLOT_W-1:0]     slot;
    logic                    db_hit;
    logic [DB_PAGE_W-1:0]    db_page;
    logic [DB_LIMIT_W-1:0]   db_limit;
    logic [DB_SHIFT_MAX-1:0] db_align;
    logic [DB_SHIFT_W-1:0]   db_shift;
  } cmd_t;

  // Settings derived from the window registers
  logic [  NUM_PORTS-1:0][      PAGE_W-1:0] mem_mask;
  logic [  NUM_PORTS-1:0][      PAGE_W-1:0] mem_pcie_masked;
  logic [  NUM_PORTS-1:0][  ADDR_W-1:DB_HI] db_base_next;
  logic [  NUM_PORTS-1:0][  DB_SHIFT_W-1:0] db_shift;
  logic [  NUM_PORTS-1:0][DB_SHIFT_MAX-1:0] db_align;
  logic [  NUM_PORTS-1:0][  DB_LIMIT_W-1:0] db_limit;

  // Address skid
  logic                                     a0_valid;
  logic                                     a0_go;
  logic                                     aw_open;
  logic                                     aw_space;
  logic [   B_SLOT_W-1:0]                   a0_slot;
  logic [   AXI_ID_W-1:0]                   a0_id;
  logic [     ADDR_W-1:0]                   a0_addr;
  logic [  AXI_LEN_W-1:0]                   a0_len;
  logic [            2:0]                   a0_size;
  logic [            1:0]                   a0_burst;
  logic                                     a0_bufferable;
  logic                                     a0_burst_ok;

  // Stage 1 compares
  logic [  NUM_PORTS-1:0]                   hit_mem;
  logic [  NUM_PORTS-1:0]                   hit_cfg;
  logic [  NUM_PORTS-1:0]                   hit_db;
  logic [  NUM_PORTS-1:0][   DB_PAGE_W-1:0] db_page;

  // Stage 1 registers
  logic                                     a1_valid;
  logic [   AXI_ID_W-1:0]                   a1_id;
  logic [   B_SLOT_W-1:0]                   a1_slot;
  logic [     ADDR_W-1:0]                   a1_addr;
  logic [  AXI_LEN_W-1:0]                   a1_len;
  logic [            2:0]                   a1_size;
  logic                                     a1_barrier;
  logic                                     a1_burst_ok;
  logic [  NUM_PORTS-1:0]                   a1_hit_mem;
  logic [  NUM_PORTS-1:0]                   a1_hit_cfg;
  logic [  NUM_PORTS-1:0]                   a1_hit_db;
  logic [  NUM_PORTS-1:0][   DB_PAGE_W-1:0] a1_db_page;

  // Stage 2 select
  logic [  NUM_PORTS-1:0]                   port_hit;
  logic [  NUM_PORTS-1:0]                   port_sel;
  logic                                     sel_mem;
  logic                                     sel_contained;
  logic [            7:0]                   sel_bus;
  logic [     PORT_W-1:0]                   sel_port;
  logic [     PAGE_W-1:0]                   sel_mask;
  logic [     PAGE_W-1:0]                   sel_pcie;
  cmd_t                                     cmd_in;
  cmd_t                                     cmd_out;
  logic [CMD_COUNT_W-1:0]                   cmd_count;

  // Derive masks, doorbell limits and the next doorbell base
  // These lag the window registers by one cycle. That is safe because a window is changed
  // only while no request to it is in flight.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_mask        <= '0;
      mem_pcie_masked <= '0;
      db_base_next    <= '0;
      db_shift        <= '0;
      db_align        <= '0;
      db_limit        <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [    PAGE_W-1:0] mask;
        logic [DB_SHIFT_W-1:0] shift;

        for (int i = 0; i < PAGE_W; i++) begin
          mask[i] = (i + PAGE_OFF_W >= int'(port_cfg[p].mem_size_log2));
        end

        if (port_cfg[p].db_stride_log2 < 4'(DB_STRIDE_MIN)) begin
          shift = '0;
        end else if (port_cfg[p].db_stride_log2 > 4'(DB_STRIDE_MAX)) begin
          shift = DB_SHIFT_W'(DB_SHIFT_MAX);
        end else begin
          shift = DB_SHIFT_W'(port_cfg[p].db_stride_log2 - DB_STRIDE_MIN);
        end

        mem_mask[p]        <= mask;
        mem_pcie_masked[p] <= port_cfg[p].mem_pcie_base & mask;
        db_base_next[p]    <= port_cfg[p].db_base[ADDR_W-1:DB_HI] + 1'b1;
        db_shift[p]        <= shift;
        db_align[p]        <= DB_SHIFT_MAX'((1 << shift) - 1);
        db_limit[p]        <= DB_LIMIT_W'(port_cfg[p].db_count) << shift;
      end
    end
  end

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
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [ADDR_W-1:DB_HI] addr_hi;
      logic [ DB_PAGE_W-1:0] addr_lo;
      logic [ DB_PAGE_W-1:0] base_lo;
      logic                  same_hi;
      logic                  next_hi;

      hit_mem[p] = port_cfg[p].mem_en &&
          (((a0_addr[ADDR_W-1:PAGE_OFF_W] ^ port_cfg[p].mem_axi_base) & mem_mask[p]) == '0);
      hit_cfg[p] = port_cfg[p].cfg_en && (a0_addr[ADDR_W-1:20] == port_cfg[p].cfg_axi_base);

      // Page of the doorbell region without a wide subtract
      addr_hi = a0_addr[ADDR_W-1:DB_HI];
      addr_lo = a0_addr[DB_HI-1:PAGE_OFF_W];
      base_lo = port_cfg[p].db_base[DB_HI-1:PAGE_OFF_W];
      same_hi = (addr_hi == port_cfg[p].db_base[ADDR_W-1:DB_HI]) && (addr_lo >= base_lo);
      next_hi = (addr_hi == db_base_next[p]) && (addr_lo < base_lo);
      hit_db[p] = port_cfg[p].db_en && (same_hi || next_hi);
      db_page[p] = addr_lo - base_lo;
    end
  end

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
      a1_hit_mem  <= hit_mem;
      a1_hit_cfg  <= hit_cfg;
      a1_hit_db   <= hit_db;
      a1_db_page  <= db_page;
    end
  end

  // Pick the lowest port, memory before configuration
  assign port_hit = a1_hit_mem | a1_hit_cfg;
  assign port_sel = port_hit & ~(port_hit - 1'b1);
  assign sel_mem = |(port_sel & a1_hit_mem);
  assign sel_contained = |(port_sel & contained);

  always_comb begin
    sel_port = '0;
    sel_mask = '0;
    sel_pcie = '0;
    sel_bus  = '0;
    cmd_in   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_sel[p]) begin
        sel_port = PORT_W'(p);
        sel_mask = mem_mask[p];
        sel_pcie = mem_pcie_masked[p];
        sel_bus  = port_cfg[p].sec_bus;
      end
      cmd_in.combine |= port_sel[p] && port_cfg[p].mem_combine;
      cmd_in.db_hit |= port_sel[p] && a1_hit_db[p];
      cmd_in.db_page |= port_sel[p] ? a1_db_page[p] : '0;
      cmd_in.db_limit |= port_sel[p] ? db_limit[p] : '0;
      cmd_in.db_align |= port_sel[p] ? db_align[p] : '0;
      cmd_in.db_shift |= port_sel[p] ? db_shift[p] : '0;
    end

    // Send nothing to a contained port, and configuration writes only to device 0
    cmd_in.forward = sel_mem && a1_burst_ok && !sel_contained;
    cmd_in.cfg = (port_hit != '0) && !sel_mem && a1_burst_ok && !sel_contained &&
        (a1_len == '0) && (a1_addr[19:15] == '0);
    cmd_in.bdf = {sel_bus, a1_addr[19:12]};
    cmd_in.port = sel_port;
    cmd_in.page = sel_pcie | (a1_addr[ADDR_W-1:PAGE_OFF_W] & ~sel_mask);
    cmd_in.offset = a1_addr[PAGE_OFF_W-1:0];
    cmd_in.size = a1_size;
    cmd_in.len = a1_len;
    cmd_in.barrier = cmd_in.forward && a1_barrier;
    cmd_in.id = a1_id;
    cmd_in.slot = a1_slot;
  end

  // Response code, fixed at decode
  assign resp_valid   = a1_valid;
  assign resp_id      = a1_id;
  assign resp_slot    = a1_slot;
  assign resp_barrier = cmd_in.barrier;
  assign resp_port    = sel_port;

  always_comb begin
    if (port_hit == '0) begin
      resp_code = AXI_DECERR;
    end else if (cmd_in.forward || glb_cfg.err_all_ones) begin
      resp_code = AXI_OKAY;
    end else begin
      resp_code = AXI_SLVERR;
    end
  end

  // Queue commands for the W path, space reserved at a0_go
  odr_fifo #(
      .WIDTH($bits(cmd_t)),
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
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd_out),
      .count    (cmd_count)
  );

  assign cmd_forward  = cmd_out.forward;
  assign cmd_cfg      = cmd_out.cfg;
  assign cmd_bdf      = cmd_out.bdf;
  assign cmd_port     = cmd_out.port;
  assign cmd_page     = cmd_out.page;
  assign cmd_offset   = cmd_out.offset;
  assign cmd_size     = cmd_out.size;
  assign cmd_len      = cmd_out.len;
  assign cmd_combine  = cmd_out.combine;
  assign cmd_barrier  = cmd_out.barrier;
  assign cmd_id       = cmd_out.id;
  assign cmd_slot     = cmd_out.slot;
  assign cmd_db_hit   = cmd_out.db_hit;
  assign cmd_db_page  = cmd_out.db_page;
  assign cmd_db_limit = cmd_out.db_limit;
  assign cmd_db_align = cmd_out.db_align;
  assign cmd_db_shift = cmd_out.db_shift;

endmodule
