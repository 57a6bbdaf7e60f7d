// APB register file

module odr_regs
  import odr_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    parameter int WCB_LINES = 8
) (
    input  logic            clk,
    input  logic            rst_n,
           odr_apb_if.slave apb,
    output port_cfg_t       port_cfg [NUM_PORTS],
    output port_ctl_t       port_ctl [NUM_PORTS],
    output glb_cfg_t        glb_cfg,
    input  port_stat_t      port_stat[NUM_PORTS],
    output logic            err_irq
);

  // Address map
  localparam int BLOCK_W = 4;
  localparam int GLB_OFS_W = 12;
  localparam int GLB_WORD_W = GLB_OFS_W - 2;
  localparam int PORT_OFS_W = 9;
  localparam int PORT_WORD_W = PORT_OFS_W - 2;
  localparam int PORT_SLOT_W = 3;
  localparam logic [BLOCK_W-1:0] BLOCK_GLOBAL = 4'h0;
  localparam logic [BLOCK_W-1:0] BLOCK_PORTS = 4'h1;

  // Byte offsets in the global block
  localparam logic [GLB_OFS_W-1:0] REG_ODR_ID = 12'h000;
  localparam logic [GLB_OFS_W-1:0] REG_ODR_BUILD = 12'h004;
  localparam logic [GLB_OFS_W-1:0] REG_ODR_CTRL = 12'h008;
  localparam logic [GLB_OFS_W-1:0] REG_ODR_IRQ_STATUS = 12'h00C;
  localparam logic [GLB_OFS_W-1:0] REG_MSI_BASE_LO = 12'h010;
  localparam logic [GLB_OFS_W-1:0] REG_MSI_BASE_HI = 12'h014;
  localparam logic [GLB_OFS_W-1:0] REG_MSI_MASK_LO = 12'h018;
  localparam logic [GLB_OFS_W-1:0] REG_MSI_MASK_HI = 12'h01C;
  localparam logic [GLB_OFS_W-1:0] REG_TICK_PRESCALE = 12'h020;
  localparam logic [GLB_OFS_W-1:0] REG_CPL_TIMEOUT = 12'h024;
  localparam logic [GLB_OFS_W-1:0] REG_STALL_TIMEOUT = 12'h028;

  localparam logic [31:0] ODR_ID = 32'h4F44_5243;
  localparam logic [31:0] ODR_BUILD = {8'(DB_MAX), 8'(NP_TAGS), 8'(WCB_LINES), 8'(NUM_PORTS)};

  // Read-write registers
  localparam int RW_ODR_CTRL = 0;
  localparam int RW_MSI_BASE_LO = 1;
  localparam int RW_MSI_BASE_HI = 2;
  localparam int RW_MSI_MASK_LO = 3;
  localparam int RW_MSI_MASK_HI = 4;
  localparam int RW_TICK_PRESCALE = 5;
  localparam int RW_CPL_TIMEOUT = 6;
  localparam int RW_STALL_TIMEOUT = 7;
  localparam int RW_REGS = 8;

  typedef struct packed {
    logic [GLB_OFS_W-1:0] offset;
    logic [31:0]          writable;
    logic [31:0]          reset_value;
  } rw_reg_t;

  localparam rw_reg_t RW_MAP[RW_REGS] = '{
      '{offset: REG_ODR_CTRL, writable: 32'h0000_0003, reset_value: 32'd0},
      '{offset: REG_MSI_BASE_LO, writable: 32'hFFFF_FFFC, reset_value: 32'd0},
      '{offset: REG_MSI_BASE_HI, writable: 32'hFFFF_FFFF, reset_value: 32'd0},
      '{offset: REG_MSI_MASK_LO, writable: 32'hFFFF_FFFC, reset_value: 32'd0},
      '{offset: REG_MSI_MASK_HI, writable: 32'hFFFF_FFFF, reset_value: 32'd0},
      '{offset: REG_TICK_PRESCALE, writable: 32'h0000_FFFF, reset_value: 32'd533},
      '{offset: REG_CPL_TIMEOUT, writable: 32'h000F_FFFF, reset_value: 32'd50000},
      '{offset: REG_STALL_TIMEOUT, writable: 32'h000F_FFFF, reset_value: 32'd1000}
  };

  logic                               setup;
  logic                               access;
  logic [          BLOCK_W-1:0]       block;
  logic [      PORT_SLOT_W-1:0]       port_slot;
  logic [        GLB_OFS_W-1:0]       glb_offset;
  logic                               glb_sel;
  logic                               glb_hit;
  logic [        NUM_PORTS-1:0]       port_sel;
  logic [        NUM_PORTS-1:0]       port_hit;
  logic                               hit;
  logic [       GLB_WORD_W-1:0]       word_q;
  logic                               glb_wr_q;
  logic [        NUM_PORTS-1:0]       port_wr_q;
  logic                               slverr_q;
  logic                               pready_q;
  logic [                 31:0]       prdata_q;
  logic [(1 << GLB_WORD_W)-1:0]       glb_wr_select;
  logic [                 31:0]       byte_mask;
  logic [          RW_REGS-1:0][31:0] rw_q;
  logic [                 31:0]       glb_rd_value;
  logic [        NUM_PORTS-1:0][31:0] port_rd_value;
  logic [                 31:0]       rd_value;
  logic [        NUM_PORTS-1:0]       irq_pending;
  logic [        NUM_PORTS-1:0]       irq_status;

  // Bits 1:0 of the address are ignored by definition of the register port
  // verilator lint_off UNUSEDSIGNAL
  logic                               unused_byte_offset;
  assign unused_byte_offset = ^apb.paddr[1:0];
  // verilator lint_on UNUSEDSIGNAL

  // Decode in the setup phase
  assign setup              = apb.psel && !apb.penable;
  assign access             = apb.psel && apb.penable;
  assign block              = apb.paddr[APB_ADDR_W-1-:BLOCK_W];
  assign port_slot          = apb.paddr[PORT_OFS_W+:PORT_SLOT_W];
  assign glb_offset         = {apb.paddr[GLB_OFS_W-1:2], 2'b00};
  assign glb_sel            = (block == BLOCK_GLOBAL);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_sel[p] = (block == BLOCK_PORTS) && (port_slot == PORT_SLOT_W'(p));
    end
  end

  assign hit = (glb_sel && glb_hit) || |(port_sel & port_hit);

  // Hold the decode for the access phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_q    <= '0;
      glb_wr_q  <= 1'b0;
      port_wr_q <= '0;
      slverr_q  <= 1'b0;
    end else begin
      word_q    <= apb.paddr[GLB_OFS_W-1:2];
      glb_wr_q  <= setup && apb.pwrite && glb_sel && glb_hit;
      port_wr_q <= (setup && apb.pwrite) ? (port_sel & port_hit) : '0;
      slverr_q  <= setup && !hit;
    end
  end

  // Select the read data of the whole map
  always_comb begin
    rd_value = glb_sel ? glb_rd_value : '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_value = rd_value | (port_sel[p] ? port_rd_value[p] : '0);
    end
  end

  // Register the response in the setup phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q <= '0;
      pready_q <= 1'b1;
    end else begin
      prdata_q <= (setup && !apb.pwrite) ? rd_value : '0;
      pready_q <= 1'b1;
    end
  end

  assign apb.prdata  = prdata_q;
  assign apb.pready  = pready_q;
  assign apb.pslverr = slverr_q;

  // Decode the global write
  always_comb begin
    glb_wr_select         = '0;
    glb_wr_select[word_q] = access && glb_wr_q;
    for (int i = 0; i < 4; i++) begin
      byte_mask[8*i+:8] = {8{apb.pstrb[i]}};
    end
  end

  // Store the global registers
  for (genvar r = 0; r < RW_REGS; r++) begin : g_rw
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rw_q[r] <= RW_MAP[r].reset_value;
      end else if (glb_wr_select[RW_MAP[r].offset[GLB_OFS_W-1:2]]) begin
        rw_q[r] <= (rw_q[r] & ~(byte_mask & RW_MAP[r].writable))
            | (apb.pwdata & byte_mask & RW_MAP[r].writable);
      end
    end
  end

  assign glb_cfg = '{
          err_all_ones: rw_q[RW_ODR_CTRL][0],
          msi_en: rw_q[RW_ODR_CTRL][1],
          msi_base: {rw_q[RW_MSI_BASE_HI], rw_q[RW_MSI_BASE_LO][31:2]},
          msi_mask: {rw_q[RW_MSI_MASK_HI], rw_q[RW_MSI_MASK_LO][31:2]},
          tick_prescale: rw_q[RW_TICK_PRESCALE][15:0],
          cpl_timeout_us: rw_q[RW_CPL_TIMEOUT][TIMEOUT_US_W-1:0],
          stall_timeout_us: rw_q[RW_STALL_TIMEOUT][TIMEOUT_US_W-1:0]
      };

  // Select the global read data
  always_comb begin
    glb_hit = 1'b1;
    case (glb_offset)
      REG_ODR_ID:         glb_rd_value = ODR_ID;
      REG_ODR_BUILD:      glb_rd_value = ODR_BUILD;
      REG_ODR_CTRL:       glb_rd_value = rw_q[RW_ODR_CTRL];
      REG_ODR_IRQ_STATUS: glb_rd_value = 32'(irq_status);
      REG_MSI_BASE_LO:    glb_rd_value = rw_q[RW_MSI_BASE_LO];
      REG_MSI_BASE_HI:    glb_rd_value = rw_q[RW_MSI_BASE_HI];
      REG_MSI_MASK_LO:    glb_rd_value = rw_q[RW_MSI_MASK_LO];
      REG_MSI_MASK_HI:    glb_rd_value = rw_q[RW_MSI_MASK_HI];
      REG_TICK_PRESCALE:  glb_rd_value = rw_q[RW_TICK_PRESCALE];
      REG_CPL_TIMEOUT:    glb_rd_value = rw_q[RW_CPL_TIMEOUT];
      REG_STALL_TIMEOUT:  glb_rd_value = rw_q[RW_STALL_TIMEOUT];
      default: begin
        glb_hit      = 1'b0;
        glb_rd_value = '0;
      end
    endcase
  end

  // Instantiate the port blocks
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    odr_regs_port u_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .setup_word (apb.paddr[PORT_OFS_W-1:2]),
        .setup_write(setup && apb.pwrite && port_sel[p]),
        .hit        (port_hit[p]),
        .rd_value   (port_rd_value[p]),
        .wr_en      (access && port_wr_q[p]),
        .wr_word    (word_q[PORT_WORD_W-1:0]),
        .wr_data    (apb.pwdata),
        .wr_strb    (apb.pstrb),
        .stat       (port_stat[p]),
        .cfg        (port_cfg[p]),
        .ctl        (port_ctl[p]),
        .irq_pending(irq_pending[p])
    );
  end

  // Register the error interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      err_irq    <= 1'b0;
    end else begin
      irq_status <= irq_pending;
      err_irq    <= |irq_pending;
    end
  end

endmodule
