// Inbound path checker

module odr_rx_checker
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    // Receive stream
    input logic                 rx_valid,
    input logic                 rx_ready,
    input logic [   DATA_W-1:0] rx_data,
    input logic                 rx_sop,
    input logic                 rx_sop_pos,
    input logic                 rx_eop,
    input logic [ DW_IDX_W-1:0] rx_eop_dw,
    // DMA master
    input logic [ AXI_ID_W-1:0] awid,
    input logic [   ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [          2:0] awsize,
    input logic [          1:0] awburst,
    input logic                 awvalid,
    input logic                 awready,
    input logic [   DATA_W-1:0] wdata,
    input logic [   STRB_W-1:0] wstrb,
    input logic                 wlast,
    input logic                 wvalid,
    input logic                 wready,
    input logic [ AXI_ID_W-1:0] bid,
    input logic [          1:0] bresp,
    input logic                 bvalid,
    input logic                 bready,
    input logic                 arvalid,
    // Credit release and error pulses
    input logic                 rx_np_release,
    input logic                 parse_take,
    input logic                 malformed_old,
    input logic                 malformed_new,
    input logic                 poisoned,
    // Write engine
    input logic                 old_go,
    input logic                 write_open,
    input logic [BEAT_DW_W-1:0] write_filled
);

  localparam int TRACK = 256;
  localparam int TRACK_W = $clog2(TRACK);

  // Beats held in the receive register, plus one taken by the parser
  localparam int NP_IN_FLIGHT = 3;

  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic [         31:0] aw_total;
  logic [         31:0] b_total;
  logic [         31:0] outstanding;

  // Burst lengths, in AW order and in W order
  logic [AXI_LEN_W-1:0] aw_len      [TRACK];
  logic [AXI_LEN_W-1:0] w_len       [TRACK];
  logic [  TRACK_W-1:0] aw_index;
  logic [  TRACK_W-1:0] w_index;
  logic [         31:0] w_bursts;
  logic [AXI_LEN_W-1:0] w_beat;
  logic                 count_check;
  logic                 count_match;

  // Non-posted requests taken and released
  logic                 start_data;
  logic [          4:0] start_typ;
  logic                 np_start;
  logic [         31:0] np_started;
  logic [         31:0] np_released;
  logic [         31:0] np_pending;

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;
  assign outstanding = aw_total - b_total;
  assign aw_index = aw_total[TRACK_W-1:0];
  assign w_index = w_bursts[TRACK_W-1:0];

  // Classify a received TLP by its Type field
  assign start_data = rx_sop_pos ? rx_data[HALF_BEAT_DWS*32+30] : rx_data[30];
  assign start_typ = rx_sop_pos ? rx_data[HALF_BEAT_DWS*32+24+:5] : rx_data[24+:5];

  always_comb begin
    case (start_typ)
      TYPE_MEM, TYPE_MEM_LOCKED: np_start = !start_data;
      TYPE_IO, TYPE_CFG0, TYPE_CFG1, TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: np_start = 1'b1;
      default: np_start = 1'b0;
    endcase
  end

  assign np_pending = np_started - np_released;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      np_started  <= '0;
      np_released <= '0;
    end else begin
      np_started  <= np_started + 32'(rx_valid && rx_ready && rx_sop && np_start);
      np_released <= np_released + 32'(rx_np_release);
    end
  end

  // Count handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_total <= '0;
      b_total  <= '0;
      w_bursts <= '0;
      w_beat   <= '0;
    end else begin
      aw_total <= aw_total + 32'(aw_fire);
      b_total  <= b_total + 32'(b_fire);
      if (w_fire) begin
        w_beat   <= wlast ? '0 : w_beat + 1'b1;
        w_bursts <= w_bursts + 32'(wlast);
      end
    end
  end

  // Pair each W burst with its AW, whichever comes first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_check <= 1'b0;
      count_match <= 1'b0;
    end else begin
      count_check <= 1'b0;
      if (aw_fire) begin
        aw_len[aw_index] <= awlen;
        if (aw_total < w_bursts) begin
          count_check <= 1'b1;
          count_match <= (w_len[aw_index] == awlen);
        end
      end
      if (w_fire && wlast) begin
        w_len[w_index] <= w_beat;
        if (w_bursts < aw_total) begin
          count_check <= 1'b1;
          count_match <= (aw_len[w_index] == w_beat);
        end
      end
      if (aw_fire && w_fire && wlast && (aw_total == w_bursts)) begin
        count_check <= 1'b1;
        count_match <= (awlen == w_beat);
      end
    end
  end

  // Receive handshake
  a_rx_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> rx_valid)
  else $error("odr_rx: rx_valid withdrawn before rx_ready");
  c_rx_rx_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready);

  a_rx_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> $stable(
      {rx_data, rx_sop, rx_sop_pos, rx_eop, rx_eop_dw}
  ))
  else $error("odr_rx: receive beat changed while stalled");
  c_rx_rx_stable :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready ##1 rx_valid);

  // AW handshake
  a_rx_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("odr_rx: awvalid withdrawn before awready");
  c_rx_aw_hold :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready);

  a_rx_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("odr_rx: AW payload changed while stalled");
  c_rx_aw_stable :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && !awready ##1 awvalid);

  // W handshake
  a_rx_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("odr_rx: wvalid withdrawn before wready");
  c_rx_w_hold :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready);

  a_rx_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("odr_rx: W payload changed while stalled");
  c_rx_w_stable :
  cover property (@(posedge clk) disable iff (!rst_n) wvalid && !wready ##1 wvalid);

  // B handshake, driven by the slave
  a_rx_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
  else $error("odr_rx: bvalid withdrawn before bready");
  c_rx_b_hold :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready);

  a_rx_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}))
  else $error("odr_rx: B payload changed while stalled");
  c_rx_b_stable :
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && !bready ##1 bvalid);

  // Burst shape
  a_rx_w_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_check |-> count_match)
  else $error("odr_rx: W burst length differs from its AWLEN");
  c_rx_w_count :
  cover property (@(posedge clk) disable iff (!rst_n) count_check);

  a_rx_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> (awid == '0) && (awsize == DMA_SIZE) && (awburst == AXI_BURST_INCR) &&
      (awaddr[1:0] == 2'b00))
  else $error("odr_rx: AW with ID %0h size %0d burst %0d", awid, awsize, awburst);
  c_rx_aw_shape :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (awlen != '0));

  // Outstanding writes and BRESP order
  a_rx_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= DMA_WR_OUTSTANDING)
  else $error("odr_rx: %0d writes outstanding", outstanding);
  c_rx_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == DMA_WR_OUTSTANDING);

  a_rx_b_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> (b_total < aw_total))
  else $error("odr_rx: BRESP %0d taken with %0d AWs issued", b_total + 1, aw_total);
  c_rx_b_after_aw :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && (outstanding > 32'd1));

  // Read channels idle
  a_rx_ar_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !arvalid)
  else $error("odr_rx: arvalid raised");
  c_rx_ar_idle :
  cover property (@(posedge clk) disable iff (!rst_n) !arvalid);

  // One NP release per received NP request
  a_rx_np_release :
  assert property (@(posedge clk) disable iff (!rst_n) rx_np_release |-> (np_pending != '0))
  else $error("odr_rx: rx_np_release with no NP request received");
  c_rx_np_release :
  cover property (@(posedge clk) disable iff (!rst_n) rx_np_release && (np_pending > 32'd1));

  a_rx_np_pending :
  assert property (@(posedge clk) disable iff (!rst_n) np_pending <= NP_IN_FLIGHT)
  else $error("odr_rx: %0d NP requests received without rx_np_release", np_pending);
  c_rx_np_pending :
  cover property (@(posedge clk) disable iff (!rst_n) np_pending == NP_IN_FLIGHT);

  // Error pulses follow a parsed beat
  a_rx_err_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      (malformed_old || malformed_new || poisoned) |-> $past(
      parse_take
  ))
  else $error("odr_rx: receive error pulse with no beat parsed");
  c_rx_err_take :
  cover property (@(posedge clk) disable iff (!rst_n) malformed_old && malformed_new);

  // Write engine state
  a_rx_old_open :
  assert property (@(posedge clk) disable iff (!rst_n) old_go |-> write_open)
  else $error("odr_rx: payload beat with no write open");
  c_rx_old_open :
  cover property (@(posedge clk) disable iff (!rst_n) old_go);

  a_rx_filled_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_filled < BEAT_DW_W'(DW_PER_BEAT))
  else $error("odr_rx: %0d lanes carried into the next beat", write_filled);
  c_rx_filled_range :
  cover property (@(posedge clk) disable iff (!rst_n) write_filled == BEAT_DW_W'(DW_PER_BEAT - 1));

endmodule

bind odr_rx odr_rx_checker u_rx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .rx_valid     (rx.valid),
    .rx_ready     (rx.ready),
    .rx_data      (rx.data),
    .rx_sop       (rx.sop),
    .rx_sop_pos   (rx.sop_pos),
    .rx_eop       (rx.eop),
    .rx_eop_dw    (rx.eop_dw),
    .awid         (dma.awid),
    .awaddr       (dma.awaddr),
    .awlen        (dma.awlen),
    .awsize       (dma.awsize),
    .awburst      (dma.awburst),
    .awvalid      (dma.awvalid),
    .awready      (dma.awready),
    .wdata        (dma.wdata),
    .wstrb        (dma.wstrb),
    .wlast        (dma.wlast),
    .wvalid       (dma.wvalid),
    .wready       (dma.wready),
    .bid          (dma.bid),
    .bresp        (dma.bresp),
    .bvalid       (dma.bvalid),
    .bready       (dma.bready),
    .arvalid      (dma.arvalid),
    .rx_np_release(rx_np_release),
    .parse_take   (u_parse.take),
    .malformed_old(rx_err.malformed_old),
    .malformed_new(rx_err.malformed_new),
    .poisoned     (rx_err.poisoned),
    .old_go       (u_dma.old_go),
    .write_open   (u_dma.write_open),
    .write_filled (u_dma.write_filled)
);
