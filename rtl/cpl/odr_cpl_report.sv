// Completion error report and drain status

module odr_cpl_report
  import odr_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       contained,
    // Tags in use and completions in the checks
    input  logic [  TAG_IDX_W:0]       tags_used,
    input  logic                       alloc,
    input  logic                       check_busy,
    output logic                       cpl_idle,
    // Errors of this cycle
    input  logic [ERR_TYPES-1:0]       check_evt,
    input  logic                       check_repeat,
    input  logic                       check_hdr_valid,
    input  logic [          3:0][31:0] check_hdr,
    input  logic                       timeout_fire,
    // Registered errors
    output logic [ERR_TYPES-1:0]       err_evt,
    output logic                       err_hdr_valid,
    output logic [          3:0][31:0] err_hdr,
    output logic                       cpl_repeat
);

  logic [ERR_TYPES-1:0] check_evt_q;

  // Drain only once the checks hold no completion received before the trigger
  // The receive side covers a completion up to the cycle in which the checks take its last beat,
  // so the checks count from that cycle to keep the two views overlapping.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cpl_idle <= 1'b1;
    end else begin
      cpl_idle <= (tags_used == '0) && !alloc && !(contained && check_busy);
    end
  end

  // Register the findings of the checks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_evt_q   <= '0;
      err_hdr_valid <= 1'b0;
      cpl_repeat    <= 1'b0;
    end else begin
      check_evt_q   <= check_evt;
      err_hdr_valid <= check_hdr_valid;
      cpl_repeat    <= check_repeat;
    end
  end

  // Pass the timeout on in the cycle in which it is taken
  // The containment unit takes this output as the timeout's error cycle, and the tag stops
  // waiting in the next cycle, so a register here would report the timeout a cycle late.
  always_comb begin
    err_evt                  = check_evt_q;
    err_evt[ERR_CPL_TIMEOUT] = timeout_fire;
  end

  always_ff @(posedge clk) begin
    err_hdr <= check_hdr;
  end

endmodule
