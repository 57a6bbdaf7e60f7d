// Register file checker

// The file holds the checkers of the register file, its port blocks and the interrupt arbiter
// verilator lint_off DECLFILENAME
module odr_regs_checker #(
    parameter int NUM_PORTS = 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [         15:0] paddr,
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [         31:0] pwdata,
    input logic [          3:0] pstrb,
    input logic [         31:0] prdata,
    input logic                 pready,
    input logic                 pslverr,
    input logic [NUM_PORTS-1:0] irq_pending,
    input logic                 err_irq
);

  localparam logic [31:0] ODR_ID = 32'h4F44_5243;
  localparam logic [16:0] PORT_LIMIT = 17'h1000 + 17'(NUM_PORTS) * 17'h200;
  localparam logic [8:0] REG_ERR_TRIGGER = 9'h078;
  localparam logic [15:0] REG_ODR_IRQ_STATUS = 16'h000C;

  logic        setup;
  logic        access;
  logic        setup_q;
  logic [15:0] paddr_q;
  logic        pwrite_q;
  logic [31:0] pwdata_q;
  logic [ 3:0] pstrb_q;
  logic        read_id;
  logic        access_absent;
  logic        read_trigger;
  logic        read_irq_status;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign read_id = setup && !pwrite && (paddr[15:2] == '0);
  assign access_absent = setup && ({1'b0, paddr} >= PORT_LIMIT);
  assign read_trigger = setup && !pwrite && (paddr[15:12] == 4'h1)
      && ({1'b0, paddr} < PORT_LIMIT) && (paddr[8:2] == REG_ERR_TRIGGER[8:2]);
  assign read_irq_status = setup && !pwrite && (paddr[15:2] == REG_ODR_IRQ_STATUS[15:2]);

  // Capture the setup phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= setup;
    end
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
  end

  // No wait states
  a_regs_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pready)
  else $error("odr_regs: pready low");
  c_regs_pready :
  cover property (@(posedge clk) disable iff (!rst_n) access && pready);

  // Access phase follows setup with the same request
  a_regs_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else $error("odr_regs: setup phase not followed by access phase");
  c_regs_access :
  cover property (@(posedge clk) disable iff (!rst_n) setup);

  a_regs_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access |-> setup_q && (paddr == paddr_q) && (pwrite == pwrite_q)
      && (pwdata == pwdata_q) && (pstrb == pstrb_q))
  else $error("odr_regs: request changed between setup and access");
  c_regs_stable :
  cover property (@(posedge clk) disable iff (!rst_n) access && pwrite);

  // Error response only in the access phase, with zero data
  a_regs_slverr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access)
  else $error("odr_regs: pslverr outside the access phase");
  c_regs_slverr_phase :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  a_regs_slverr_data :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> (prdata == '0))
  else $error("odr_regs: read data %08x with pslverr", prdata);
  c_regs_slverr_data :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && !pwrite);

  // Read data only in a read access phase
  a_regs_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(access && !pwrite) |-> (prdata == '0))
  else $error("odr_regs: read data %08x outside a read", prdata);
  c_regs_rdata_idle :
  cover property (@(posedge clk) disable iff (!rst_n) access && !pwrite && (prdata != '0));

  // Absent port blocks and space above them
  a_regs_absent :
  assert property (@(posedge clk) disable iff (!rst_n) access_absent |=> pslverr)
  else $error("odr_regs: no pslverr for offset %04x", paddr_q);
  c_regs_absent :
  cover property (@(posedge clk) disable iff (!rst_n) access_absent);

  // Identifier
  a_regs_id :
  assert property (@(posedge clk) disable iff (!rst_n) read_id |=> !pslverr && (prdata == ODR_ID))
  else $error("odr_regs: ODR_ID read %08x", prdata);
  c_regs_id :
  cover property (@(posedge clk) disable iff (!rst_n) read_id);

  // Software trigger and link down always contain
  a_regs_trigger_always :
  assert property (@(posedge clk) disable iff (!rst_n) read_trigger |=> (prdata[14:13] == 2'b11))
  else $error("odr_regs: ERR_TRIGGER read %08x", prdata);
  c_regs_trigger_always :
  cover property (@(posedge clk) disable iff (!rst_n) read_trigger);

  // Interrupt status names the pending ports
  a_regs_irq_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_irq_status |=> (prdata[NUM_PORTS-1:0] == $past(
      irq_pending, 2
  )))
  else $error("odr_regs: ODR_IRQ_STATUS read %08x", prdata);
  c_regs_irq_status :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_irq_status ##1 (prdata[NUM_PORTS-1:0] != '0));

  // Interrupt line is the OR of the status that software reads
  a_regs_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_irq_status |=> ((prdata[NUM_PORTS-1:0] != '0) == $past(
      err_irq
  )))
  else $error("odr_regs: err_irq %0b with ODR_IRQ_STATUS %08x", $past(err_irq), prdata);
  c_regs_irq :
  cover property (@(posedge clk) disable iff (!rst_n) read_irq_status && err_irq);

endmodule

module odr_regs_port_checker
  import odr_pkg::*;
#(
    parameter int WORD_W = 7
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic       [WORD_W-1:0] setup_word,
    input logic                    hit,
    input logic       [      31:0] rd_value,
    input logic                    wr_en,
    input logic       [WORD_W-1:0] wr_word,
    input logic       [      31:0] wr_data,
    input logic       [       3:0] wr_strb,
    input port_stat_t              stat,
    input port_ctl_t               ctl,
    input logic                    irq_pending
);

  localparam int WORDS = 1 << WORD_W;
  localparam int EVENT_COUNTERS = 6;
  localparam logic [31:0] TRIGGER_ALWAYS = 32'h0000_6000;

  // Word indices of the port block
  localparam logic [WORD_W-1:0] W_PORT_CFG = WORD_W'(9'h000 >> 2);
  localparam logic [WORD_W-1:0] W_PORT_LINK = WORD_W'(9'h004 >> 2);
  localparam logic [WORD_W-1:0] W_MEM_AXI_LO = WORD_W'(9'h010 >> 2);
  localparam logic [WORD_W-1:0] W_MEM_AXI_HI = WORD_W'(9'h014 >> 2);
  localparam logic [WORD_W-1:0] W_MEM_PCIE_LO = WORD_W'(9'h018 >> 2);
  localparam logic [WORD_W-1:0] W_MEM_PCIE_HI = WORD_W'(9'h01C >> 2);
  localparam logic [WORD_W-1:0] W_MEM_CTRL = WORD_W'(9'h020 >> 2);
  localparam logic [WORD_W-1:0] W_CFG_AXI_LO = WORD_W'(9'h030 >> 2);
  localparam logic [WORD_W-1:0] W_CFG_AXI_HI = WORD_W'(9'h034 >> 2);
  localparam logic [WORD_W-1:0] W_CFG_CTRL = WORD_W'(9'h038 >> 2);
  localparam logic [WORD_W-1:0] W_DB_BASE_LO = WORD_W'(9'h040 >> 2);
  localparam logic [WORD_W-1:0] W_DB_BASE_HI = WORD_W'(9'h044 >> 2);
  localparam logic [WORD_W-1:0] W_DB_CTRL = WORD_W'(9'h048 >> 2);
  localparam logic [WORD_W-1:0] W_WCB_HOLD = WORD_W'(9'h050 >> 2);
  localparam logic [WORD_W-1:0] W_CONTAIN_CTRL = WORD_W'(9'h060 >> 2);
  localparam logic [WORD_W-1:0] W_CONTAIN_STATUS = WORD_W'(9'h064 >> 2);
  localparam logic [WORD_W-1:0] W_ERR_STATUS = WORD_W'(9'h070 >> 2);
  localparam logic [WORD_W-1:0] W_ERR_CLASS = WORD_W'(9'h074 >> 2);
  localparam logic [WORD_W-1:0] W_ERR_TRIGGER = WORD_W'(9'h078 >> 2);
  localparam logic [WORD_W-1:0] W_ERR_IRQ_EN = WORD_W'(9'h07C >> 2);
  localparam logic [WORD_W-1:0] W_ERR_LOG = WORD_W'(9'h080 >> 2);
  localparam logic [WORD_W-1:0] W_ERR_LOG_HDR0 = WORD_W'(9'h084 >> 2);
  localparam logic [WORD_W-1:0] W_CREDIT_P_LIMIT = WORD_W'(9'h0A0 >> 2);
  localparam logic [WORD_W-1:0] W_TAG_STATUS = WORD_W'(9'h0B8 >> 2);
  localparam logic [WORD_W-1:0] W_ERR_COUNT0 = WORD_W'(9'h100 >> 2);
  localparam logic [WORD_W-1:0] W_CNT_DB_WRITE = WORD_W'(9'h140 >> 2);

  // Writable bits of the read-write registers, zero for every other word
  function automatic logic [31:0] writable(input logic [WORD_W-1:0] word);
    case (word)
      W_PORT_CFG:                  return 32'h00FF_FFFF;
      W_PORT_LINK:                 return 32'h0000_0717;
      W_MEM_AXI_LO, W_MEM_PCIE_LO: return 32'hFFFF_F000;
      W_MEM_AXI_HI, W_MEM_PCIE_HI: return 32'hFFFF_FFFF;
      W_MEM_CTRL:                  return 32'h0000_3F03;
      W_CFG_AXI_LO:                return 32'hFFF0_0000;
      W_CFG_AXI_HI:                return 32'hFFFF_FFFF;
      W_CFG_CTRL:                  return 32'h0000_0001;
      W_DB_BASE_LO:                return 32'hFFFF_F000;
      W_DB_BASE_HI:                return 32'hFFFF_FFFF;
      W_DB_CTRL:                   return 32'h007F_0F01;
      W_WCB_HOLD:                  return 32'h0000_FFFF;
      W_ERR_CLASS, W_ERR_IRQ_EN:   return 32'h0000_FFFF;
      W_ERR_TRIGGER:               return 32'h0000_FFFF & ~TRIGGER_ALWAYS;
      default:                     return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(input logic [WORD_W-1:0] word);
    case (word)
      W_WCB_HOLD:    return 32'd256;
      W_ERR_CLASS:   return 32'h0000_6033;
      W_ERR_TRIGGER: return 32'h0000_0033;
      default:       return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic is_rw(input logic [WORD_W-1:0] word);
    return (word inside {W_PORT_CFG, W_PORT_LINK, [W_MEM_AXI_LO : W_MEM_CTRL],
        [W_CFG_AXI_LO : W_CFG_CTRL], [W_DB_BASE_LO : W_DB_CTRL], W_WCB_HOLD,
        [W_ERR_CLASS : W_ERR_IRQ_EN]});
  endfunction

  logic         [              31:0]       byte_mask;
  logic         [              31:0]       shadow            [WORDS];
  logic         [     ERR_TYPES-1:0][31:0] err_count_model;
  logic         [     ERR_TYPES-1:0]       err_count_write;
  logic         [     ERR_TYPES-1:0]       err_count_write_q;
  logic         [EVENT_COUNTERS-1:0]       event_pulse;
  logic         [EVENT_COUNTERS-1:0]       event_pulse_q;
  logic         [EVENT_COUNTERS-1:0][31:0] event_count_model;
  credit_stat_t [               2:0]       credit_q;
  logic         [       TAG_IDX_W:0]       tags_used_q;
  logic                                    expect_hit;
  logic         [              31:0]       expected;
  logic                                    contain_write;
  logic                                    status_write;
  logic                                    log_write;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      byte_mask[8*i+:8] = {8{wr_strb[i]}};
    end
  end

  assign contain_write = wr_en && (wr_word == W_CONTAIN_CTRL);
  assign status_write = wr_en && (wr_word == W_ERR_STATUS);
  assign log_write = wr_en && (wr_word == W_ERR_LOG);

  // A counter write drops the error reports of its cycle and the next, which are two cycles late
  always_comb begin
    for (int c = 0; c < ERR_TYPES; c++) begin
      err_count_write[c] = wr_en && (wr_word == W_ERR_COUNT0 + WORD_W'(c));
    end
  end

  // Follow the writes, counters and the registered status
  assign event_pulse = {
    stat.tx_evt.np_req,
    stat.wcb_evt.merge,
    stat.tx_evt.mwr_tlp,
    stat.tx_evt.db_tlp,
    stat.wcb_evt.supersede,
    stat.wcb_evt.db_write
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WORDS; w++) begin
        shadow[w] <= reset_value(WORD_W'(w));
      end
      err_count_model   <= '0;
      err_count_write_q <= '0;
      event_pulse_q     <= '0;
      event_count_model <= '0;
      credit_q          <= '0;
      tags_used_q       <= '0;
    end else begin
      if (wr_en) begin
        shadow[wr_word] <= (shadow[wr_word] & ~(byte_mask & writable(wr_word))) |
            (wr_data & byte_mask & writable(wr_word));
      end
      err_count_write_q <= err_count_write;
      for (int c = 0; c < ERR_TYPES; c++) begin
        if (err_count_write[c]) begin
          err_count_model[c] <= 32'd0;
        end else if (!err_count_write_q[c]) begin
          err_count_model[c] <= err_count_model[c] + 32'(stat.err_evt[c]);
        end
      end
      event_pulse_q <= event_pulse;
      for (int e = 0; e < EVENT_COUNTERS; e++) begin
        event_count_model[e] <= ((wr_en && (wr_word == W_CNT_DB_WRITE + WORD_W'(e)))
            ? 32'd0 : event_count_model[e]) + 32'(event_pulse_q[e]);
      end
      credit_q    <= {stat.credit_cpl, stat.credit_np, stat.credit_p};
      tags_used_q <= stat.tags_used;
    end
  end

  // Expected read value of the addressed word
  always_comb begin
    expect_hit = 1'b1;
    expected   = '0;
    if (is_rw(setup_word)) begin
      expected = shadow[setup_word] | ((setup_word == W_ERR_TRIGGER) ? TRIGGER_ALWAYS : '0);
    end else if ((setup_word >= W_ERR_COUNT0) && (setup_word < W_ERR_COUNT0 + WORD_W'(ERR_TYPES))) begin
      expected = err_count_model[setup_word-W_ERR_COUNT0];
    end else if ((setup_word >= W_CNT_DB_WRITE)
        && (setup_word < W_CNT_DB_WRITE + WORD_W'(EVENT_COUNTERS))) begin
      expected = event_count_model[setup_word-W_CNT_DB_WRITE];
    end else if ((setup_word >= W_CREDIT_P_LIMIT) && (setup_word < W_TAG_STATUS)) begin
      if (setup_word[0]) begin
        expected = {
          12'd0,
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].data_used,
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].hdr_used
        };
      end else begin
        expected = {
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].init,
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].data_inf,
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].hdr_inf,
          9'd0,
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].data_limit,
          credit_q[(setup_word-W_CREDIT_P_LIMIT)>>1].hdr_limit
        };
      end
    end else if ((setup_word >= W_ERR_LOG_HDR0) && (setup_word < W_ERR_LOG_HDR0 + WORD_W'(4))) begin
      expected = stat.err_log.hdr[setup_word-W_ERR_LOG_HDR0];
    end else begin
      case (setup_word)
        W_CONTAIN_CTRL: expected = '0;
        W_CONTAIN_STATUS: begin
          expected = {28'd0, stat.link_up, stat.armed, stat.drained, stat.contained};
        end
        W_ERR_STATUS: expected = 32'(stat.err_status);
        W_ERR_LOG: begin
          expected = {stat.err_log.valid, 22'd0, stat.err_log.has_hdr, 4'd0, stat.err_log.code};
        end
        W_TAG_STATUS: expected = 32'(tags_used_q);
        default: expect_hit = 1'b0;
      endcase
    end
  end

  // Decode and read data of every word
  a_regs_port_hit :
  assert property (@(posedge clk) disable iff (!rst_n) hit == expect_hit)
  else $error("odr_regs_port: word %02x hit %0b, expected %0b", setup_word, hit, expect_hit);
  c_regs_port_hit :
  cover property (@(posedge clk) disable iff (!rst_n) !hit);

  a_regs_port_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_value == expected)
  else $error("odr_regs_port: word %02x reads %08x, expected %08x", setup_word, rd_value, expected);
  c_regs_port_read :
  cover property (@(posedge clk) disable iff (!rst_n) is_rw(setup_word) && (rd_value != '0));

  // Containment controls pulse in the access phase of their write
  a_regs_port_contain_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n)
      {ctl.sw_trigger, ctl.arm, ctl.release_req}
      == (contain_write && wr_strb[0] ? {wr_data[0], wr_data[1], wr_data[2]} : 3'b000))
  else
    $error("odr_regs_port: CONTAIN_CTRL pulses %03b", {ctl.sw_trigger, ctl.arm, ctl.release_req});
  c_regs_port_contain_ctrl :
  cover property (@(posedge clk) disable iff (!rst_n) ctl.release_req && stat.armed);

  a_regs_port_err_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.err_clear == (status_write ? (wr_data[ERR_TYPES-1:0] & byte_mask[ERR_TYPES-1:0]) : '0))
  else $error("odr_regs_port: err_clear %04x", ctl.err_clear);
  c_regs_port_err_clear :
  cover property (@(posedge clk) disable iff (!rst_n) ctl.err_clear != '0);

  a_regs_port_log_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.log_clear == (log_write && wr_strb[3] && wr_data[31]))
  else $error("odr_regs_port: log_clear %0b", ctl.log_clear);
  c_regs_port_log_clear :
  cover property (@(posedge clk) disable iff (!rst_n) ctl.log_clear && stat.err_log.valid);

  a_regs_port_trigger_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl.err_trigger == (shadow[W_ERR_TRIGGER][ERR_TYPES-1:0] | TRIGGER_ALWAYS[ERR_TYPES-1:0]))
  else $error("odr_regs_port: trigger mask %04x", ctl.err_trigger);
  c_regs_port_trigger_mask :
  cover property (@(posedge clk) disable iff (!rst_n) wr_en && (wr_word == W_ERR_TRIGGER));

  // Pending while an enabled status bit is set
  a_regs_port_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_pending == |(stat.err_status & shadow[W_ERR_IRQ_EN][ERR_TYPES-1:0]))
  else
    $error(
        "odr_regs_port: irq_pending %0b with status %04x and enable %04x",
        irq_pending,
        stat.err_status,
        shadow[W_ERR_IRQ_EN]
    );
  c_regs_port_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_pending);

endmodule

module odr_irq_checker #(
    parameter int NUM_PORTS = 2,
    parameter int PORT_W = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [NUM_PORTS-1:0]       request,
    input logic [NUM_PORTS-1:0][63:0] request_addr,
    input logic [NUM_PORTS-1:0][31:0] request_data,
    input logic [NUM_PORTS-1:0]       port_ready,
    input logic                       msi_valid,
    input logic                       msi_ready,
    input logic [   PORT_W-1:0]       msi_port,
    input logic [         63:0]       msi_addr,
    input logic [         31:0]       msi_data
);

  logic                 accept;
  logic                 accept_q;
  logic                 valid_q;
  logic [   PORT_W-1:0] port_q;
  logic                 new_message;
  logic [NUM_PORTS-1:0] waiting;
  logic [NUM_PORTS-1:0] waiting_q;
  int                   passed_over [NUM_PORTS];

  assign accept = msi_valid && msi_ready;
  assign new_message = msi_valid && (!valid_q || accept_q);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      waiting[p] = request[p] && !port_ready[p] && !(msi_valid && (msi_port == PORT_W'(p)));
    end
  end

  // Count the messages of other ports sent while a port waits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q  <= 1'b0;
      valid_q   <= 1'b0;
      port_q    <= '0;
      waiting_q <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        passed_over[p] <= 0;
      end
    end else begin
      accept_q  <= accept;
      valid_q   <= msi_valid;
      port_q    <= msi_port;
      waiting_q <= waiting;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (new_message && (msi_port == PORT_W'(p))) begin
          passed_over[p] <= 0;
        end else if (new_message && waiting_q[p]) begin
          passed_over[p] <= passed_over[p] + 1;
        end
      end
    end
  end

  // Output handshake
  a_irq_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      msi_valid && !msi_ready |=> msi_valid && $stable(
      msi_port
  ) && $stable(
      msi_addr
  ) && $stable(
      msi_data
  ))
  else $error("odr_irq: message withdrawn or changed before msi_ready");
  c_irq_out_stable :
  cover property (@(posedge clk) disable iff (!rst_n) msi_valid && !msi_ready ##1 accept);

  // The output mirrors the head of the port it names until that port is popped
  a_irq_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      msi_valid |-> request[msi_port] && (request_addr[msi_port] == msi_addr)
      && (request_data[msi_port] == msi_data))
  else $error("odr_irq: message of port %0d differs from the head of its queue", msi_port);
  c_irq_head :
  cover property (@(posedge clk) disable iff (!rst_n) accept ##1 accept ##1 accept);

  // A port is popped only in the cycle after its message was accepted at the output
  a_irq_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_ready == ((accept_q ? (NUM_PORTS'(1) << port_q) : '0)))
  else $error("odr_irq: port ready %b without an accepted message", port_ready);
  c_irq_pop :
  cover property (@(posedge clk) disable iff (!rst_n) (port_ready & request) != '0);

  a_irq_once :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> !(msi_valid && (msi_port == $past(
      msi_port
  ))))
  else $error("odr_irq: message of port %0d offered twice", msi_port);
  c_irq_once :
  cover property (@(posedge clk) disable iff (!rst_n) accept ##1 accept);

  // Input handshake of every port queue
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_irq_in_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        request[p] && !port_ready[p] |=> request[p] && $stable(
        request_addr[p]
    ) && $stable(
        request_data[p]
    ))
    else $error("odr_irq: port %0d withdrew or changed its message", p);
    c_irq_in_stable :
    cover property (@(posedge clk) disable iff (!rst_n) request[p] && port_ready[p]);

    // Round robin, a waiting port is passed over fewer than NUM_PORTS times
    a_irq_fair :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[p] < NUM_PORTS)
    else $error("odr_irq: port %0d passed over %0d times", p, passed_over[p]);
    c_irq_fair :
    cover property (@(posedge clk) disable iff (!rst_n) passed_over[p] == NUM_PORTS - 1);
  end

endmodule

bind odr_regs odr_regs_checker #(
    .NUM_PORTS(NUM_PORTS)
) u_regs_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .paddr      (apb.paddr),
    .psel       (apb.psel),
    .penable    (apb.penable),
    .pwrite     (apb.pwrite),
    .pwdata     (apb.pwdata),
    .pstrb      (apb.pstrb),
    .prdata     (apb.prdata),
    .pready     (apb.pready),
    .pslverr    (apb.pslverr),
    .irq_pending(irq_pending),
    .err_irq    (err_irq)
);

bind odr_regs_port odr_regs_port_checker #(
    .WORD_W(WORD_W)
) u_regs_port_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .setup_word (setup_word),
    .hit        (hit),
    .rd_value   (rd_value),
    .wr_en      (wr_en),
    .wr_word    (wr_word),
    .wr_data    (wr_data),
    .wr_strb    (wr_strb),
    .stat       (stat),
    .ctl        (ctl),
    .irq_pending(irq_pending)
);

bind odr_irq odr_irq_checker #(
    .NUM_PORTS(NUM_PORTS),
    .PORT_W   (PORT_W)
) u_irq_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .request     (request),
    .request_addr(request_addr),
    .request_data(request_data),
    .port_ready  (pop_q),
    .msi_valid   (msi_valid),
    .msi_ready   (msi_ready),
    .msi_port    (msi_port),
    .msi_addr    (msi_addr),
    .msi_data    (msi_data)
);

// verilator lint_on DECLFILENAME
