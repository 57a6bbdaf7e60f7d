// Register file checker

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
  logic        any_irq_q;

  assign setup = psel && !penable;
  assign access = psel && penable;
  assign read_id = setup && !pwrite && (paddr[15:2] == '0);
  assign access_absent = setup && ({1'b0, paddr} >= PORT_LIMIT);
  assign read_trigger = setup && !pwrite && (paddr[15:12] == 4'h1)
      && ({1'b0, paddr} < PORT_LIMIT) && (paddr[8:2] == REG_ERR_TRIGGER[8:2]);

  // Capture the setup phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_q   <= 1'b0;
      any_irq_q <= 1'b0;
    end else begin
      setup_q   <= setup;
      any_irq_q <= |irq_pending;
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

  // Interrupt follows the enabled status
  a_regs_irq :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (err_irq == any_irq_q))
  else $error("odr_regs: err_irq does not follow the enabled status");
  c_regs_irq :
  cover property (@(posedge clk) disable iff (!rst_n) err_irq);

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
