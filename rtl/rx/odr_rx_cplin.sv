// Completions to the tracker

module odr_rx_cplin
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic                                   hdr_push,
    input  rx_cplin_t                              hdr_entry,
    output logic                                   hdr_ready,
    input  logic                                   data_push,
    input  logic                                   data_final,
    input  logic            [     DATA_W-1:0]      data,
    input  logic            [DW_PER_BEAT-1:0]      dw_en,
    output logic                                   data_ready,
    input  logic            [ UP_FENCE_W-1:0]      bresp_count,
    input  logic            [ UP_FENCE_W-1:0]      msi_count,
    input  logic            [            1:0][7:0] look_tag,
    output logic            [            1:0]      look_waiting,
    input  logic            [            1:0]      look_start,
    output logic                                   busy,
           odr_cplin_if.src                        cplin
);

  localparam int DATA_ENTRY_W = 1 + DW_PER_BEAT + DATA_W;

  logic                         head_valid;
  logic                         head_ready;
  rx_cplin_t                    head;
  logic                         beat_valid;
  logic                         beat_ready;
  logic      [DATA_ENTRY_W-1:0] beat;
  logic                         beat_final;
  logic      [ DW_PER_BEAT-1:0] beat_dw_en;
  logic      [      DATA_W-1:0] beat_data;
  logic                         mid;
  logic                         fire;

  // Headers
  odr_fifo #(
      .WIDTH($bits(rx_cplin_t)),
      .DEPTH(CPLIN_HDR_DEPTH)
  ) u_hdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (hdr_push),
      .in_ready (hdr_ready),
      .in_data  (hdr_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Payload beats on address lanes
  odr_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(CPLIN_DATA_DEPTH)
  ) u_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (data_push),
      .in_ready (data_ready),
      .in_data  ({data_final, dw_en, data}),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {beat_final, beat_dw_en, beat_data} = beat;

  // Pair each header with its beats
  always_comb begin
    if (mid) begin
      cplin.valid = beat_valid;
      cplin.eop   = beat_final;
    end else if (head.no_data) begin
      cplin.valid = head_valid;
      cplin.eop   = 1'b1;
    end else begin
      cplin.valid = head_valid && beat_valid;
      cplin.eop   = beat_final;
    end
  end

  assign fire = cplin.valid && cplin.ready;
  assign head_ready = fire && !mid;
  assign beat_ready = fire && (mid || !head.no_data);

  assign cplin.sop = !mid;
  assign cplin.hdr = head.hdr;
  assign cplin.raw = head.raw;
  assign cplin.wr_fence = head.wr_fence;
  assign cplin.msi_fence = head.msi_fence;
  assign cplin.waiting = head.waiting;
  assign cplin.data = (!mid && head.no_data) ? '0 : beat_data;
  assign cplin.dw_en = (!mid && head.no_data) ? '0 : beat_dw_en;
  assign cplin.look_tag = look_tag;
  assign look_waiting = cplin.look_waiting;
  assign cplin.look_start = look_start;
  assign cplin.bresp_count = bresp_count;
  assign cplin.msi_count = msi_count;

  // Hold a completion in the drain condition from its header to its last beat
  assign busy = head_valid || mid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      mid <= 1'b0;
    end else if (fire) begin
      mid <= !cplin.eop;
    end
  end

endmodule
