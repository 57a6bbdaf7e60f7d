// Posted line scanner

module odr_tx_scan
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic                       desc_valid,
    output logic                       desc_ready,
    input  logic     [LINE_ADDR_W-1:0] desc_addr,
    input  logic     [ LINE_BYTES-1:0] desc_be,
    input  logic                       desc_db,
    output logic                       flag_valid,
    input  logic                       flag_ready,
    output logic                       flag_used,
    output logic                       pending,
    output logic                       out_valid,
    input  logic                       out_ready,
    output tx_line_t                   out_line
);

  localparam int DESC_W = LINE_ADDR_W + LINE_BYTES + 1;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0]         addr;
    logic [LINE_ADDR_W-1:0]         addr_next;
    logic [LINE_BYTES-1:0]          be;
    logic                           db;
    logic [LINE_DWS-1:0]            used;
    logic                           full_first;
    logic                           end_first;
    logic [LINE_DWS-1:0][POS_W-1:0] run_end;
    logic [LINE_DWS-1:0]            run_open;
  } scan_t;

  logic                       desc_fifo_ready;
  // verilator lint_off UNUSEDSIGNAL
  logic     [            1:0] desc_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                       in_valid;
  logic                       in_ready;
  logic     [LINE_ADDR_W-1:0] in_addr;
  logic     [ LINE_BYTES-1:0] in_be;
  logic                       in_db;
  logic                       in_used;
  logic                       in_take;

  logic     [   LINE_DWS-1:0] dw_used;
  logic     [   LINE_DWS-1:0] dw_full;
  logic     [   LINE_DWS-1:0] dw_start;
  logic     [   LINE_DWS-1:0] dw_end;
  scan_t                      scan_next;

  logic                       scan_valid;
  scan_t                      scan;
  logic                       scan_ready;

  tx_line_t                   line_next;

  // Register the descriptor stream
  odr_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(2)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (desc_valid && !flush),
      .in_ready (desc_fifo_ready),
      .in_data  ({desc_addr, desc_be, desc_db}),
      .out_valid(in_valid),
      .out_ready(in_ready),
      .out_data ({in_addr, in_be, in_db}),
      .count    (desc_count)
  );

  assign desc_ready = desc_fifo_ready && !flush;

  // Drop lines without bytes here, but still tell the data side
  assign in_used    = |in_be;
  assign flag_valid = in_valid && (scan_ready || !in_used) && !flush;
  assign flag_used  = in_used;
  assign in_ready   = flag_ready && (scan_ready || !in_used);
  assign in_take    = in_valid && in_ready && in_used && !flush;

  // Classify each DW by its byte enables
  always_comb begin
    for (int d = 0; d < LINE_DWS; d++) begin
      logic [3:0] be4;
      be4         = in_be[4*d+:4];
      dw_used[d]  = |be4;
      dw_full[d]  = &be4;
      dw_start[d] = (be4 == 4'b1111) || (be4 == 4'b1110) || (be4 == 4'b1100) || (be4 == 4'b1000);
      dw_end[d]   = (be4 == 4'b1111) || (be4 == 4'b0111) || (be4 == 4'b0011) || (be4 == 4'b0001);
    end
  end

  // Find the run end for every possible start
  always_comb begin
    scan_next.addr       = in_addr;
    scan_next.addr_next  = in_addr + 1'b1;
    scan_next.be         = in_be;
    scan_next.db         = in_db;
    scan_next.used       = dw_used;
    scan_next.full_first = dw_full[0];
    scan_next.end_first  = dw_end[0];
    for (int i = 0; i < LINE_DWS; i++) begin
      logic found;
      found                 = 1'b0;
      scan_next.run_end[i]  = POS_W'(i);
      scan_next.run_open[i] = 1'b0;
      if (dw_start[i]) begin
        scan_next.run_end[i]  = POS_W'(LINE_DWS - 1);
        scan_next.run_open[i] = 1'b1;
        for (int j = i + 1; j < LINE_DWS; j++) begin
          if (!found && !dw_full[j]) begin
            found                 = 1'b1;
            scan_next.run_end[i]  = dw_end[j] ? POS_W'(j) : POS_W'(j - 1);
            scan_next.run_open[i] = 1'b0;
          end
        end
      end
    end
  end

  // Tell the planner that a descriptor is still on its way
  assign pending = in_valid || scan_valid;

  // Stage one
  assign scan_ready = !scan_valid || out_ready || !out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_valid <= 1'b0;
    end else if (scan_ready) begin
      scan_valid <= in_take;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_ready && in_take) begin
      scan <= scan_next;
    end
  end

  // Find the next start after every run
  always_comb begin
    line_next.addr        = scan.addr;
    line_next.addr_next   = scan.addr_next;
    line_next.be          = scan.be;
    line_next.db          = scan.db;
    line_next.run_end     = scan.run_end;
    line_next.run_open    = scan.run_open;
    line_next.first_start = '0;
    for (int j = LINE_DWS - 1; j >= 0; j--) begin
      if (scan.used[j]) begin
        line_next.first_start = POS_W'(j);
      end
    end
    for (int i = 0; i < LINE_DWS; i++) begin
      line_next.run_next[i] = (POS_W + 1)'(LINE_DWS);
      for (int j = LINE_DWS - 1; j > 0; j--) begin
        if (scan.used[j] && (POS_W'(j) > scan.run_end[i])) begin
          line_next.run_next[i] = (POS_W + 1)'(j);
        end
      end
    end
    line_next.cont_ok   = scan.full_first || scan.end_first;
    line_next.cont_end  = scan.full_first ? scan.run_end[0] : '0;
    line_next.cont_open = scan.full_first && scan.run_open[0];
    line_next.cont_next = (POS_W + 1)'(LINE_DWS);
    for (int j = LINE_DWS - 1; j > 0; j--) begin
      if (scan.used[j] && (POS_W'(j) > line_next.cont_end)) begin
        line_next.cont_next = (POS_W + 1)'(j);
      end
    end
  end

  // Stage two
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else if (out_ready || !out_valid) begin
      out_valid <= scan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if ((out_ready || !out_valid) && scan_valid) begin
      out_line <= line_next;
    end
  end

endmodule
