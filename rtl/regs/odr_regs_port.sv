// Port register block

module odr_regs_port
  import odr_pkg::*;
#(
    localparam int OFS_W  = 9,
    localparam int WORD_W = OFS_W - 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic       [WORD_W-1:0] setup_word,
    input  logic                    setup_write,
    output logic                    hit,
    output logic       [      31:0] rd_value,
    input  logic                    wr_en,
    input  logic       [WORD_W-1:0] wr_word,
    input  logic       [      31:0] wr_data,
    input  logic       [       3:0] wr_strb,
    input  port_stat_t              stat,
    output port_cfg_t               cfg,
    output port_ctl_t               ctl,
    output logic                    irq_pending
);

  // Byte offsets in the port block
  localparam logic [OFS_W-1:0] REG_PORT_CFG = 9'h000;
  localparam logic [OFS_W-1:0] REG_PORT_LINK = 9'h004;
  localparam logic [OFS_W-1:0] REG_MEM_AXI_LO = 9'h010;
  localparam logic [OFS_W-1:0] REG_MEM_AXI_HI = 9'h014;
  localparam logic [OFS_W-1:0] REG_MEM_PCIE_LO = 9'h018;
  localparam logic [OFS_W-1:0] REG_MEM_PCIE_HI = 9'h01C;
  localparam logic [OFS_W-1:0] REG_MEM_CTRL = 9'h020;
  localparam logic [OFS_W-1:0] REG_CFG_AXI_LO = 9'h030;
  localparam logic [OFS_W-1:0] REG_CFG_AXI_HI = 9'h034;
  localparam logic [OFS_W-1:0] REG_CFG_CTRL = 9'h038;
  localparam logic [OFS_W-1:0] REG_DB_BASE_LO = 9'h040;
  localparam logic [OFS_W-1:0] REG_DB_BASE_HI = 9'h044;
  localparam logic [OFS_W-1:0] REG_DB_CTRL = 9'h048;
  localparam logic [OFS_W-1:0] REG_WCB_HOLD = 9'h050;
  localparam logic [OFS_W-1:0] REG_CONTAIN_CTRL = 9'h060;
  localparam logic [OFS_W-1:0] REG_CONTAIN_STATUS = 9'h064;
  localparam logic [OFS_W-1:0] REG_ERR_STATUS = 9'h070;
  localparam logic [OFS_W-1:0] REG_ERR_CLASS = 9'h074;
  localparam logic [OFS_W-1:0] REG_ERR_TRIGGER = 9'h078;
  localparam logic [OFS_W-1:0] REG_ERR_IRQ_EN = 9'h07C;
  localparam logic [OFS_W-1:0] REG_ERR_LOG = 9'h080;
  localparam logic [OFS_W-1:0] REG_ERR_LOG_HDR0 = 9'h084;
  localparam logic [OFS_W-1:0] REG_ERR_LOG_HDR1 = 9'h088;
  localparam logic [OFS_W-1:0] REG_ERR_LOG_HDR2 = 9'h08C;
  localparam logic [OFS_W-1:0] REG_ERR_LOG_HDR3 = 9'h090;
  localparam logic [OFS_W-1:0] REG_CREDIT_P_LIMIT = 9'h0A0;
  localparam logic [OFS_W-1:0] REG_CREDIT_P_USED = 9'h0A4;
  localparam logic [OFS_W-1:0] REG_CREDIT_NP_LIMIT = 9'h0A8;
  localparam logic [OFS_W-1:0] REG_CREDIT_NP_USED = 9'h0AC;
  localparam logic [OFS_W-1:0] REG_CREDIT_CPL_LIMIT = 9'h0B0;
  localparam logic [OFS_W-1:0] REG_CREDIT_CPL_USED = 9'h0B4;
  localparam logic [OFS_W-1:0] REG_TAG_STATUS = 9'h0B8;
  localparam logic [OFS_W-1:0] REG_ERR_COUNT = 9'h100;
  localparam logic [OFS_W-1:0] REG_EVENT_COUNT = 9'h140;

  // Read-write registers
  localparam int RW_PORT_CFG = 0;
  localparam int RW_PORT_LINK = 1;
  localparam int RW_MEM_AXI_LO = 2;
  localparam int RW_MEM_AXI_HI = 3;
  localparam int RW_MEM_PCIE_LO = 4;
  localparam int RW_MEM_PCIE_HI = 5;
  localparam int RW_MEM_CTRL = 6;
  localparam int RW_CFG_AXI_LO = 7;
  localparam int RW_CFG_AXI_HI = 8;
  localparam int RW_CFG_CTRL = 9;
  localparam int RW_DB_BASE_LO = 10;
  localparam int RW_DB_BASE_HI = 11;
  localparam int RW_DB_CTRL = 12;
  localparam int RW_WCB_HOLD = 13;
  localparam int RW_ERR_CLASS = 14;
  localparam int RW_ERR_TRIGGER = 15;
  localparam int RW_ERR_IRQ_EN = 16;
  localparam int RW_REGS = 17;

  typedef struct packed {
    logic [OFS_W-1:0] offset;
    logic [31:0]      writable;
    logic [31:0]      reset_value;
  } rw_reg_t;

  // Software trigger and link down always contain, so their trigger bits are not stored
  localparam logic [31:0] TRIGGER_ALWAYS = 32'(ERR_TRIGGER_ALWAYS);

  localparam rw_reg_t RW_MAP[RW_REGS] = '{
      '{offset: REG_PORT_CFG, writable: 32'h00FF_FFFF, reset_value: 32'd0},
      '{offset: REG_PORT_LINK, writable: 32'h0000_0717, reset_value: 32'd0},
      '{offset: REG_MEM_AXI_LO, writable: 32'hFFFF_F000, reset_value: 32'd0},
      '{offset: REG_MEM_AXI_HI, writable: 32'hFFFF_FFFF, reset_value: 32'd0},
      '{offset: REG_MEM_PCIE_LO, writable: 32'hFFFF_F000, reset_value: 32'd0},
      '{offset: REG_MEM_PCIE_HI, writable: 32'hFFFF_FFFF, reset_value: 32'd0},
      '{offset: REG_MEM_CTRL, writable: 32'h0000_3F03, reset_value: 32'd0},
      '{offset: REG_CFG_AXI_LO, writable: 32'hFFF0_0000, reset_value: 32'd0},
      '{offset: REG_CFG_AXI_HI, writable: 32'hFFFF_FFFF, reset_value: 32'd0},
      '{offset: REG_CFG_CTRL, writable: 32'h0000_0001, reset_value: 32'd0},
      '{offset: REG_DB_BASE_LO, writable: 32'hFFFF_F000, reset_value: 32'd0},
      '{offset: REG_DB_BASE_HI, writable: 32'hFFFF_FFFF, reset_value: 32'd0},
      '{offset: REG_DB_CTRL, writable: 32'h007F_0F01, reset_value: 32'd0},
      '{offset: REG_WCB_HOLD, writable: 32'h0000_FFFF, reset_value: 32'd256},
      '{offset: REG_ERR_CLASS, writable: 32'h0000_FFFF, reset_value: 32'(ERR_CLASS_RESET)},
      '{
          offset: REG_ERR_TRIGGER,
          writable: 32'h0000_FFFF & ~TRIGGER_ALWAYS,
          reset_value: 32'(ERR_TRIGGER_RESET) & ~TRIGGER_ALWAYS
      },
      '{offset: REG_ERR_IRQ_EN, writable: 32'h0000_FFFF, reset_value: 32'd0}
  };

  // Counter layout
  localparam int EVENT_COUNTERS = 6;
  localparam int COUNT_W = 32;
  localparam int ERR_COUNT_WORD = int'(REG_ERR_COUNT[OFS_W-1:2]);
  localparam int EVENT_COUNT_WORD = int'(REG_EVENT_COUNT[OFS_W-1:2]);
  localparam int CREDIT_TYPES = 3;

  localparam logic [WORD_W-1:0] WORD_CONTAIN_CTRL = REG_CONTAIN_CTRL[OFS_W-1:2];
  localparam logic [WORD_W-1:0] WORD_ERR_STATUS = REG_ERR_STATUS[OFS_W-1:2];
  localparam logic [WORD_W-1:0] WORD_ERR_LOG = REG_ERR_LOG[OFS_W-1:2];

  logic         [         OFS_W-1:0]              rd_offset;
  logic         [ (1 << WORD_W)-1:0]              wr_select;
  logic         [              31:0]              byte_mask;
  logic         [       RW_REGS-1:0][       31:0] rw_q;

  logic                                           ctl_sw_trigger_q;
  logic                                           ctl_arm_q;
  logic                                           ctl_release_q;
  logic                                           ctl_log_clear_q;
  logic         [     ERR_TYPES-1:0]              ctl_err_clear_q;

  wcb_evt_t                                       wcb_evt_q;
  tx_evt_t                                        tx_evt_q;
  credit_stat_t [  CREDIT_TYPES-1:0]              credit_q;
  logic         [       TAG_IDX_W:0]              tags_used_q;

  logic         [     ERR_TYPES-1:0][COUNT_W-1:0] err_count;
  logic         [     ERR_TYPES-1:0]              err_count_written_q;
  logic         [EVENT_COUNTERS-1:0]              event_pulse;
  logic         [EVENT_COUNTERS-1:0][COUNT_W-1:0] event_count;
  logic         [  CREDIT_TYPES-1:0][       31:0] credit_limit;
  logic         [  CREDIT_TYPES-1:0][       31:0] credit_used;

  // Decode the write
  always_comb begin
    wr_select = '0;
    wr_select[wr_word] = wr_en;
    for (int i = 0; i < 4; i++) begin
      byte_mask[8*i+:8] = {8{wr_strb[i]}};
    end
  end

  // Store the read-write registers
  for (genvar r = 0; r < RW_REGS; r++) begin : g_rw
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rw_q[r] <= RW_MAP[r].reset_value;
      end else if (wr_select[RW_MAP[r].offset[OFS_W-1:2]]) begin
        rw_q[r] <= (rw_q[r] & ~(byte_mask & RW_MAP[r].writable))
            | (wr_data & byte_mask & RW_MAP[r].writable);
      end
    end
  end

  // Map the registers onto the port settings
  assign cfg = '{
          mem_en: rw_q[RW_MEM_CTRL][0],
          mem_combine: rw_q[RW_MEM_CTRL][1],
          mem_size_log2: rw_q[RW_MEM_CTRL][13:8],
          mem_axi_base: {rw_q[RW_MEM_AXI_HI], rw_q[RW_MEM_AXI_LO][31:12]},
          mem_pcie_base: {rw_q[RW_MEM_PCIE_HI], rw_q[RW_MEM_PCIE_LO][31:12]},
          cfg_en: rw_q[RW_CFG_CTRL][0],
          cfg_axi_base: {rw_q[RW_CFG_AXI_HI], rw_q[RW_CFG_AXI_LO][31:20]},
          db_en: rw_q[RW_DB_CTRL][0],
          db_base: {rw_q[RW_DB_BASE_HI], rw_q[RW_DB_BASE_LO][31:12]},
          db_stride_log2: rw_q[RW_DB_CTRL][11:8],
          db_count: rw_q[RW_DB_CTRL][16+:DB_CNT_W],
          hold_limit: rw_q[RW_WCB_HOLD][15:0],
          requester_id: rw_q[RW_PORT_CFG][15:0],
          sec_bus: rw_q[RW_PORT_CFG][23:16],
          mps: rw_q[RW_PORT_LINK][2:0],
          rcb128: rw_q[RW_PORT_LINK][4],
          cpl_boundary: rw_q[RW_PORT_LINK][10:8]
      };

  // Raise the containment and error controls
  // The pulses are decoded in the setup phase and registered, so that they leave as flop outputs
  // in the access phase and their effect is visible to the next access.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_sw_trigger_q <= 1'b0;
      ctl_arm_q        <= 1'b0;
      ctl_release_q    <= 1'b0;
      ctl_log_clear_q  <= 1'b0;
      ctl_err_clear_q  <= '0;
    end else begin
      ctl_sw_trigger_q <= setup_write && (setup_word == WORD_CONTAIN_CTRL) && wr_strb[0]
          && wr_data[0];
      ctl_arm_q <= setup_write && (setup_word == WORD_CONTAIN_CTRL) && wr_strb[0] && wr_data[1];
      ctl_release_q <= setup_write && (setup_word == WORD_CONTAIN_CTRL) && wr_strb[0] && wr_data[2];
      ctl_log_clear_q <= setup_write && (setup_word == WORD_ERR_LOG) && wr_strb[3] && wr_data[31];
      ctl_err_clear_q <= (setup_write && (setup_word == WORD_ERR_STATUS))
          ? (wr_data[ERR_TYPES-1:0] & byte_mask[ERR_TYPES-1:0]) : '0;
    end
  end

  assign ctl = '{
          sw_trigger: ctl_sw_trigger_q,
          arm: ctl_arm_q,
          release_req: ctl_release_q,
          log_clear: ctl_log_clear_q,
          err_clear: ctl_err_clear_q,
          err_trigger: rw_q[RW_ERR_TRIGGER][ERR_TYPES-1:0] | ERR_TRIGGER_ALWAYS
      };

  // Raise the interrupt while an enabled status bit is set
  assign irq_pending = |(stat.err_status & rw_q[RW_ERR_IRQ_EN][ERR_TYPES-1:0]);

  // Register the traffic status of the other units
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wcb_evt_q   <= '0;
      tx_evt_q    <= '0;
      credit_q    <= '0;
      tags_used_q <= '0;
    end else begin
      wcb_evt_q   <= stat.wcb_evt;
      tx_evt_q    <= stat.tx_evt;
      credit_q    <= {stat.credit_cpl, stat.credit_np, stat.credit_p};
      tags_used_q <= stat.tags_used;
    end
  end

  // Count errors, several of one code in a cycle
  // The error reports lag their error cycle by two cycles, so a counter write drops the reports of
  // its own cycle and the next one, and counts from the report of an error in the write's cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_count           <= '0;
      err_count_written_q <= '0;
    end else begin
      for (int i = 0; i < ERR_TYPES; i++) begin
        err_count_written_q[i] <= wr_select[ERR_COUNT_WORD+i];
        if (wr_select[ERR_COUNT_WORD+i]) begin
          err_count[i] <= '0;
        end else if (!err_count_written_q[i]) begin
          err_count[i] <= err_count[i] + COUNT_W'(stat.err_evt[i]);
        end
      end
    end
  end

  // Gather traffic events in register order
  assign event_pulse = {
    tx_evt_q.np_req,
    wcb_evt_q.merge,
    tx_evt_q.mwr_tlp,
    tx_evt_q.db_tlp,
    wcb_evt_q.supersede,
    wcb_evt_q.db_write
  };

  // Count traffic events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count <= '0;
    end else begin
      for (int i = 0; i < EVENT_COUNTERS; i++) begin
        if (wr_select[EVENT_COUNT_WORD+i]) begin
          event_count[i] <= COUNT_W'(event_pulse[i]);
        end else begin
          event_count[i] <= event_count[i] + COUNT_W'(event_pulse[i]);
        end
      end
    end
  end

  // Format the credit registers
  always_comb begin
    for (int t = 0; t < CREDIT_TYPES; t++) begin
      credit_limit[t] = {
        credit_q[t].init,
        credit_q[t].data_inf,
        credit_q[t].hdr_inf,
        9'd0,
        credit_q[t].data_limit,
        credit_q[t].hdr_limit
      };
      credit_used[t] = {12'd0, credit_q[t].data_used, credit_q[t].hdr_used};
    end
  end

  // Select the read data
  assign rd_offset = {setup_word, 2'b00};

  always_comb begin
    rd_value = '0;
    hit      = 1'b1;
    if (rd_offset[OFS_W-1:6] == REG_ERR_COUNT[OFS_W-1:6]) begin
      rd_value = err_count[rd_offset[5:2]];
    end else if (rd_offset[OFS_W-1:5] == REG_EVENT_COUNT[OFS_W-1:5]) begin
      hit      = (rd_offset[4:2] < 3'(EVENT_COUNTERS));
      rd_value = hit ? event_count[rd_offset[4:2]] : '0;
    end else begin
      case (rd_offset)
        REG_PORT_CFG: rd_value = rw_q[RW_PORT_CFG];
        REG_PORT_LINK: rd_value = rw_q[RW_PORT_LINK];
        REG_MEM_AXI_LO: rd_value = rw_q[RW_MEM_AXI_LO];
        REG_MEM_AXI_HI: rd_value = rw_q[RW_MEM_AXI_HI];
        REG_MEM_PCIE_LO: rd_value = rw_q[RW_MEM_PCIE_LO];
        REG_MEM_PCIE_HI: rd_value = rw_q[RW_MEM_PCIE_HI];
        REG_MEM_CTRL: rd_value = rw_q[RW_MEM_CTRL];
        REG_CFG_AXI_LO: rd_value = rw_q[RW_CFG_AXI_LO];
        REG_CFG_AXI_HI: rd_value = rw_q[RW_CFG_AXI_HI];
        REG_CFG_CTRL: rd_value = rw_q[RW_CFG_CTRL];
        REG_DB_BASE_LO: rd_value = rw_q[RW_DB_BASE_LO];
        REG_DB_BASE_HI: rd_value = rw_q[RW_DB_BASE_HI];
        REG_DB_CTRL: rd_value = rw_q[RW_DB_CTRL];
        REG_WCB_HOLD: rd_value = rw_q[RW_WCB_HOLD];
        REG_CONTAIN_CTRL: rd_value = '0;
        REG_CONTAIN_STATUS:
        rd_value = {28'd0, stat.link_up, stat.armed, stat.drained, stat.contained};
        REG_ERR_STATUS: rd_value = 32'(stat.err_status);
        REG_ERR_CLASS: rd_value = rw_q[RW_ERR_CLASS];
        REG_ERR_TRIGGER: rd_value = rw_q[RW_ERR_TRIGGER] | TRIGGER_ALWAYS;
        REG_ERR_IRQ_EN: rd_value = rw_q[RW_ERR_IRQ_EN];
        REG_ERR_LOG: begin
          rd_value = {stat.err_log.valid, 22'd0, stat.err_log.has_hdr, 4'd0, stat.err_log.code};
        end
        REG_ERR_LOG_HDR0: rd_value = stat.err_log.hdr[0];
        REG_ERR_LOG_HDR1: rd_value = stat.err_log.hdr[1];
        REG_ERR_LOG_HDR2: rd_value = stat.err_log.hdr[2];
        REG_ERR_LOG_HDR3: rd_value = stat.err_log.hdr[3];
        REG_CREDIT_P_LIMIT: rd_value = credit_limit[0];
        REG_CREDIT_P_USED: rd_value = credit_used[0];
        REG_CREDIT_NP_LIMIT: rd_value = credit_limit[1];
        REG_CREDIT_NP_USED: rd_value = credit_used[1];
        REG_CREDIT_CPL_LIMIT: rd_value = credit_limit[2];
        REG_CREDIT_CPL_USED: rd_value = credit_used[2];
        REG_TAG_STATUS: rd_value = 32'(tags_used_q);
        default: hit = 1'b0;
      endcase
    end
  end

endmodule
