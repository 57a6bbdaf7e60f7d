// MMIO window decode

module odr_mmio_window
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Only the window fields and the secondary bus are read.
    // verilator lint_off UNUSEDSIGNAL
    input port_cfg_t port_cfg[NUM_PORTS],
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_PORTS-1:0] contained,

    // Compare, registered by load
    input logic              load,
    input logic [PAGE_W-1:0] addr_page,

    // Select, on the page of the registered address
    input  logic [      PAGE_W-1:0] held_page,
    output logic                    hit,
    output logic                    hit_mem,
    output logic                    hit_contained,
    output logic [      PORT_W-1:0] port,
    output logic [      PAGE_W-1:0] page,
    output logic [            15:0] bdf,
    output logic                    combine,
    output logic                    db_hit,
    output logic [   DB_PAGE_W-1:0] db_page,
    output logic [  DB_LIMIT_W-1:0] db_limit,
    output logic [DB_SHIFT_MAX-1:0] db_align,
    output logic [  DB_SHIFT_W-1:0] db_shift
);

  localparam int DB_HI = PAGE_OFF_W + DB_PAGE_W;
  localparam int CFG_PAGE_LO = 20 - PAGE_OFF_W;

  // Settings derived from the window registers
  logic [NUM_PORTS-1:0][      PAGE_W-1:0] mem_mask;
  logic [NUM_PORTS-1:0][      PAGE_W-1:0] mem_pcie_masked;
  logic [NUM_PORTS-1:0][  ADDR_W-1:DB_HI] db_base_next;
  logic [NUM_PORTS-1:0][  DB_SHIFT_W-1:0] port_db_shift;
  logic [NUM_PORTS-1:0][DB_SHIFT_MAX-1:0] port_db_align;
  logic [NUM_PORTS-1:0][  DB_LIMIT_W-1:0] port_db_limit;

  // Compares
  logic [NUM_PORTS-1:0]                   hit_mem_d;
  logic [NUM_PORTS-1:0]                   hit_cfg_d;
  logic [NUM_PORTS-1:0]                   hit_db_d;
  logic [NUM_PORTS-1:0][   DB_PAGE_W-1:0] db_page_d;
  logic [NUM_PORTS-1:0]                   hit_mem_q;
  logic [NUM_PORTS-1:0]                   hit_cfg_q;
  logic [NUM_PORTS-1:0]                   hit_db_q;
  logic [NUM_PORTS-1:0][   DB_PAGE_W-1:0] db_page_q;

  // Select
  logic [NUM_PORTS-1:0]                   port_hit;
  logic [NUM_PORTS-1:0]                   port_sel;
  logic [   PAGE_W-1:0]                   sel_mask;
  logic [   PAGE_W-1:0]                   sel_pcie;
  logic [          7:0]                   sel_bus;

  // Derive masks, doorbell limits and the next doorbell base
  // These lag the window registers by one cycle. That is safe because a window is changed
  // only while no request to it is in flight.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_mask        <= '0;
      mem_pcie_masked <= '0;
      db_base_next    <= '0;
      port_db_shift   <= '0;
      port_db_align   <= '0;
      port_db_limit   <= '0;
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
        port_db_shift[p]   <= shift;
        port_db_align[p]   <= DB_SHIFT_MAX'((1 << shift) - 1);
        port_db_limit[p]   <= DB_LIMIT_W'(port_cfg[p].db_count) << shift;
      end
    end
  end

  // Compare against every window
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [ADDR_W-1:DB_HI] addr_hi;
      logic [ DB_PAGE_W-1:0] addr_lo;
      logic [ DB_PAGE_W-1:0] base_lo;
      logic                  same_hi;
      logic                  next_hi;

      hit_mem_d[p] = port_cfg[p].mem_en &&
          (((addr_page ^ port_cfg[p].mem_axi_base) & mem_mask[p]) == '0);
      hit_cfg_d[p] = port_cfg[p].cfg_en &&
          (addr_page[PAGE_W-1:CFG_PAGE_LO] == port_cfg[p].cfg_axi_base);

      // Page of the doorbell region without a wide subtract
      addr_hi = addr_page[PAGE_W-1:DB_PAGE_W];
      addr_lo = addr_page[DB_PAGE_W-1:0];
      base_lo = port_cfg[p].db_base[DB_HI-1:PAGE_OFF_W];
      same_hi = (addr_hi == port_cfg[p].db_base[ADDR_W-1:DB_HI]) && (addr_lo >= base_lo);
      next_hi = (addr_hi == db_base_next[p]) && (addr_lo < base_lo);
      hit_db_d[p] = port_cfg[p].db_en && (same_hi || next_hi);
      db_page_d[p] = addr_lo - base_lo;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      hit_mem_q <= hit_mem_d;
      hit_cfg_q <= hit_cfg_d;
      hit_db_q  <= hit_db_d;
      db_page_q <= db_page_d;
    end
  end

  // Pick the lowest port, memory before configuration
  assign port_hit = hit_mem_q | hit_cfg_q;
  assign port_sel = port_hit & ~(port_hit - 1'b1);
  assign hit = port_hit != '0;
  assign hit_mem = |(port_sel & hit_mem_q);
  assign hit_contained = |(port_sel & contained);

  always_comb begin
    port     = '0;
    sel_mask = '0;
    sel_pcie = '0;
    sel_bus  = '0;
    combine  = 1'b0;
    db_hit   = 1'b0;
    db_page  = '0;
    db_limit = '0;
    db_align = '0;
    db_shift = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_sel[p]) begin
        port     = PORT_W'(p);
        sel_mask = mem_mask[p];
        sel_pcie = mem_pcie_masked[p];
        sel_bus  = port_cfg[p].sec_bus;
      end
      combine |= port_sel[p] && port_cfg[p].mem_combine;
      db_hit |= port_sel[p] && hit_db_q[p];
      db_page |= port_sel[p] ? db_page_q[p] : '0;
      db_limit |= port_sel[p] ? port_db_limit[p] : '0;
      db_align |= port_sel[p] ? port_db_align[p] : '0;
      db_shift |= port_sel[p] ? port_db_shift[p] : '0;
    end
  end

  // Translate the page and form the configuration target
  assign page = sel_pcie | (held_page & ~sel_mask);
  assign bdf  = {sel_bus, held_page[7:0]};

endmodule
