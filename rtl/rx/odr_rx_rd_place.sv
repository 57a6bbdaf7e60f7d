// DMA read data placement

module odr_rx_rd_place
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      contained,
    input  logic                      release_pulse,
    // AXI read data
    input  logic                      r_valid,
    output logic                      r_ready,
    input  logic     [    DATA_W-1:0] r_data,
    input  logic     [           1:0] r_resp,
    input  logic                      r_last,
    // Placement of the read being returned
    input  logic     [CBUF_PTR_W-1:0] info_word,
    input  logic                      info_half,
    input  logic                      info_final,
    input  logic     [    PAGE_W-1:5] info_addr,
    output logic                      read_return,
    // Completion buffer for CplD formation
    output logic                      done_valid,
    output rx_done_t                  done,
    input  logic                      done_ready,
    input  logic                      buf_read,
    input  logic     [CBUF_PTR_W-1:0] buf_read_word,
    output logic                      buf_read_slot,
    output logic     [    LINE_W-1:0] buf_rdata,
    output logic                      err_axi_resp
);

  localparam int WQ_DEPTH = 4;
  localparam int WQ_W = CBUF_PTR_W + LINE_W + 2 + PAGE_W;
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  // Read data return
  logic                  r_fire;
  logic                  r_first;
  logic [CBUF_PTR_W-1:0] r_word_next;
  logic                  r_half_next;
  logic [    PAGE_W-1:5] r_addr_next;
  logic [CBUF_PTR_W-1:0] r_word;
  logic                  r_half;
  logic [    PAGE_W-1:5] r_addr;
  logic                  r_bad;
  logic                  req_err;
  logic [    PAGE_W-1:0] req_err_addr;
  logic [    DATA_W-1:0] low_half;
  logic                  wq_push;
  // verilator lint_off UNUSEDSIGNAL
  logic                  wq_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                  wq_valid;
  logic                  wq_pop;
  logic [      WQ_W-1:0] wq_in;
  logic [      WQ_W-1:0] wq_out;
  logic [  WQ_CNT_W-1:0] wq_count;
  logic [CBUF_PTR_W-1:0] wq_word;
  logic [    LINE_W-1:0] wq_data;
  logic                  wq_done;
  logic                  wq_err;
  logic [    PAGE_W-1:0] wq_err_addr;
  logic                  done_in_ready;

  // Completion buffer port
  logic                  write_slot;
  logic                  ram_ce;
  logic                  ram_we;
  logic [CBUF_PTR_W-1:0] ram_addr;

  // Place each R beat in its half of a 64-byte word
  assign r_fire = r_valid && r_ready;
  assign read_return = r_fire && r_last;
  assign r_word = r_first ? info_word : r_word_next;
  assign r_half = r_first ? info_half : r_half_next;
  assign r_addr = r_first ? info_addr : r_addr_next;
  assign r_bad = (r_resp != AXI_OKAY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_first      <= 1'b1;
      r_word_next  <= '0;
      r_half_next  <= 1'b0;
      r_addr_next  <= '0;
      req_err      <= 1'b0;
      req_err_addr <= '0;
      err_axi_resp <= 1'b0;
    end else begin
      err_axi_resp <= r_fire && r_bad;
      if (r_fire) begin
        r_first     <= r_last;
        r_word_next <= r_word + CBUF_PTR_W'(r_half);
        r_half_next <= !r_half;
        r_addr_next <= r_addr + 1'b1;
        if (r_last && info_final) begin
          req_err <= 1'b0;
        end else if (r_bad && !req_err) begin
          req_err      <= 1'b1;
          req_err_addr <= {r_addr, 5'b00000};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire && !r_half) begin
      low_half <= r_data;
    end
  end

  // Words waiting for the write slot
  assign wq_push = r_fire && (r_half || r_last) && !contained;
  assign wq_in = {
    r_word,
    r_half ? {r_data, low_half} : {r_data, r_data},
    r_last && info_final,
    req_err || r_bad,
    req_err ? req_err_addr : {r_addr, 5'b00000}
  };

  odr_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (contained || release_pulse),
      .in_valid (wq_push),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_out),
      .count    (wq_count)
  );

  assign {wq_word, wq_data, wq_done, wq_err, wq_err_addr} = wq_out;

  // Registered RREADY, high when the queue has room for the next beat's word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= (wq_count + WQ_CNT_W'(wq_push) - WQ_CNT_W'(wq_pop)) < WQ_CNT_W'(WQ_DEPTH);
    end
  end

  // Alternate write and read slots on the single-port buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_slot <= 1'b0;
    end else begin
      write_slot <= !write_slot;
    end
  end

  assign wq_pop = write_slot && wq_valid && done_in_ready;
  assign buf_read_slot = !write_slot;
  assign ram_ce = wq_pop || (buf_read && !write_slot);
  assign ram_we = write_slot;
  assign ram_addr = write_slot ? wq_word : buf_read_word;

  odr_spram #(
      .DEPTH(CBUF_WORDS),
      .WIDTH(LINE_W)
  ) u_buffer (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(wq_data),
      .rdata(buf_rdata)
  );

  // Requests whose read data is all in the buffer
  odr_fifo #(
      .WIDTH($bits(rx_done_t)),
      .DEPTH(JOB_DEPTH)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (contained || release_pulse),
      .in_valid (wq_pop && wq_done),
      .in_ready (done_in_ready),
      .in_data  ({wq_err, wq_err_addr}),
      .out_valid(done_valid),
      .out_ready(done_ready),
      .out_data (done),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

endmodule
