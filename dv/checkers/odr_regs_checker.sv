// Register file checker

// The file holds the checkers of the register file and of its port blocks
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
    input logic                 clk,
    input logic                 rst_n,
    input logic [   WORD_W-1:0] rd_word,
    input logic                 rd_en,
    input logic [         31:0] rd_data,
    input logic                 wr_en,
    input logic [   WORD_W-1:0] wr_word,
    input logic [ERR_TYPES-1:0] wr_data,
    input logic [          3:0] wr_strb,
    input logic                 link_up,
    input logic [ERR_TYPES-1:0] err_event,
    input logic                 irq_pending
);

  localparam logic [WORD_W-1:0] WORD_CONTAIN_CTRL = WORD_W'(9'h060 >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_STATUS = WORD_W'(9'h070 >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_IRQ_EN = WORD_W'(9'h07C >> 2);

  logic [ERR_TYPES-1:0] byte_mask;
  logic [ERR_TYPES-1:0] status_clear;
  logic [ERR_TYPES-1:0] status;
  logic [ERR_TYPES-1:0] irq_enable;
  logic                 link_up_d1;
  logic                 link_up_d2;
  logic                 sw_trigger;
  logic                 link_down;
  logic                 read_status;
  logic                 read_irq_enable;

  // Decode the APB writes seen by the port
  always_comb begin
    for (int i = 0; i < ERR_TYPES; i++) begin
      byte_mask[i] = wr_strb[i/8];
    end
  end

  assign status_clear = (wr_en && (wr_word == WORD_ERR_STATUS)) ? (wr_data & byte_mask) : '0;
  assign sw_trigger = wr_en && (wr_word == WORD_CONTAIN_CTRL) && wr_strb[0] && wr_data[0];
  assign read_status = rd_en && (rd_word == WORD_ERR_STATUS);
  assign read_irq_enable = rd_en && (rd_word == WORD_ERR_IRQ_EN);

  // Follow the status register bits and the enables as software sees them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status     <= '0;
      irq_enable <= '0;
      link_up_d1 <= 1'b0;
      link_up_d2 <= 1'b0;
    end else begin
      status     <= (status & ~status_clear) | err_event;
      link_up_d1 <= link_up;
      link_up_d2 <= link_up_d1;
      if (wr_en && (wr_word == WORD_ERR_IRQ_EN)) begin
        irq_enable <= (irq_enable & ~byte_mask) | (wr_data & byte_mask);
      end
    end
  end

  // Link down is raised from the port status, which the register block samples twice
  assign link_down = link_up_d2 && !link_up_d1;

  // Local error sources
  a_regs_port_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      (err_event[ERR_SW_TRIGGER] == sw_trigger) && (err_event[ERR_LINK_DOWN] == link_down))
  else
    $error(
        "odr_regs_port: error events %04x, trigger %0b, link down %0b",
        err_event,
        sw_trigger,
        link_down
    );
  c_regs_port_event :
  cover property (@(posedge clk) disable iff (!rst_n) link_down);

  // Status and enables read back as tracked
  a_regs_port_status_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_status |=> (rd_data == 32'($past(
      status
  ))))
  else $error("odr_regs_port: ERR_STATUS read %08x, expected %04x", rd_data, $past(status));
  c_regs_port_status_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_status && (status != '0));

  a_regs_port_irq_en_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_irq_enable |=> (rd_data == 32'($past(
      irq_enable
  ))))
  else $error("odr_regs_port: ERR_IRQ_EN read %08x, expected %04x", rd_data, $past(irq_enable));
  c_regs_port_irq_en_read :
  cover property (@(posedge clk) disable iff (!rst_n) read_irq_enable && (irq_enable != '0));

  // Pending while an enabled status bit is set
  a_regs_port_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq_pending == |(status & irq_enable))
  else
    $error(
        "odr_regs_port: irq_pending %0b with status %04x and enable %04x",
        irq_pending,
        status,
        irq_enable
    );
  c_regs_port_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq_pending);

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
    .rd_word    (rd_word),
    .rd_en      (rd_en),
    .rd_data    (rd_data),
    .wr_en      (wr_en),
    .wr_word    (wr_word),
    .wr_data    (wr_data[ERR_TYPES-1:0]),
    .wr_strb    (wr_strb),
    .link_up    (stat.link_up),
    .err_event  (err_event),
    .irq_pending(irq_pending)
);

// verilator lint_on DECLFILENAME
