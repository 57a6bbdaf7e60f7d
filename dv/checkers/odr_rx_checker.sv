// Inbound path checker

module odr_rx_checker
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // Receive stream
    input logic                  rx_valid,
    input logic                  rx_ready,
    input logic [    DATA_W-1:0] rx_data,
    input logic                  rx_sop,
    input logic                  rx_sop_pos,
    input logic                  rx_eop,
    input logic [  DW_IDX_W-1:0] rx_eop_dw,
    // DMA master
    input logic [  AXI_ID_W-1:0] awid,
    input logic [    ADDR_W-1:0] awaddr,
    input logic [ AXI_LEN_W-1:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic                  awready,
    input logic [    DATA_W-1:0] wdata,
    input logic [    STRB_W-1:0] wstrb,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [    ADDR_W-1:0] araddr,
    input logic [ AXI_LEN_W-1:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  arvalid,
    input logic                  arready,
    input logic [           1:0] rresp,
    input logic                  rvalid,
    input logic                  rready,
    input logic                  rlast,
    // Credit release and error pulses
    input logic                  link_up,
    input logic                  rx_np_release,
    input logic                  parse_take,
    input logic [ ERR_TYPES-1:0] parse_evt,
    input logic                  parse_hdr_valid,
    input logic [ ERR_TYPES-1:0] rx_detect,
    input logic [ ERR_TYPES-1:0] screen_detect,
    input logic [ ERR_TYPES-1:0] cpl_detect,
    // Open TLP in the screen and the parser
    input logic                  screen_open,
    input logic                  parse_open,
    input logic                  parse_valid,
    // Write engine
    input logic                  old_go,
    input logic                  write_open,
    input logic [ BEAT_DW_W-1:0] write_filled,
    input logic                  open_push,
    input logic [ AXI_LEN_W-1:0] write_beats,
    input logic                  old_push,
    // Receive NP queue
    input logic [           1:0] np_push,
    input logic [           1:0] np_room,
    input logic [  NP_CNT_W-1:0] np_count,
    // Read engine and completion buffer
    input logic                  ar_issue,
    input logic [UP_FENCE_W-1:0] ar_wr_fence,
    input logic [UP_FENCE_W-1:0] ar_msi_fence,
    input logic [CBUF_CNT_W-1:0] free_words,
    input logic [           2:0] seg_words,
    // Upstream sequence numbers and counts
    input logic [           1:0] msi_push,
    input logic [           1:0] msi_held,
    // Fence marks
    input logic                  msi_head_valid,
    input logic                  msi_head_ready,
    input logic                  msi_reached,
    input logic [  NP_CNT_W-1:0] np_wr_passed,
    input logic [  NP_CNT_W-1:0] np_msi_passed,
    input logic                  plan_req_valid,
    input logic                  plan_fence_ok,
    input logic                  plan_finish,
    input logic [UP_FENCE_W-1:0] wr_seq,
    input logic [UP_FENCE_W-1:0] msi_seq,
    input logic [UP_FENCE_W-1:0] bresp_count,
    input logic [UP_FENCE_W-1:0] msi_count,
    // Interrupt and completion outputs
    input logic                  msi_valid,
    input logic                  msi_ready,
    input logic [    ADDR_W-1:0] msi_addr,
    input logic [          31:0] msi_data,
    input logic                  cpl_valid,
    input logic                  cpl_ready,
    input logic [    DATA_W-1:0] cpl_data,
    input logic                  cpl_sop,
    input logic                  cpl_eop,
    input logic [  DW_IDX_W-1:0] cpl_eop_dw,
    input logic                  cplin_valid,
    input logic                  cplin_ready,
    input logic                  cplin_sop,
    input logic                  cplin_eop,
    input logic [    DATA_W-1:0] cplin_data,
    // Containment
    input logic                  contained,
    input logic                  release_pulse
);

  localparam int TRACK = 256;
  localparam int TRACK_W = $clog2(TRACK);

  // Requests held in the receive register, the parser's hand-over register and the NP queue
  localparam int NP_IN_FLIGHT = RX_NP_DEPTH + 6;

  // Beats between the receive screen and the parser's report: two in the receive register and
  // one in the parser's report stage
  localparam int DETECT_IN_FLIGHT = 3;
  localparam logic [ERR_TYPES-1:0] AXI_CODE = ERR_TYPES'(1) << ERR_AXI_RESP;

  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;
  logic [          31:0] aw_total;
  logic [          31:0] b_total;
  logic [          31:0] outstanding;

  // Burst lengths, in AW order and in W order
  logic [ AXI_LEN_W-1:0] aw_len         [    TRACK];
  logic [ AXI_LEN_W-1:0] w_len          [    TRACK];
  logic [   TRACK_W-1:0] aw_index;
  logic [   TRACK_W-1:0] w_index;
  logic [          31:0] w_bursts;
  logic [ AXI_LEN_W-1:0] w_beat;
  logic                  count_check;
  logic                  count_match;
  logic                  w_held;
  logic                  ar_held;

  // Non-posted requests taken and released
  logic                  start_data;
  logic [           4:0] start_typ;
  logic                  np_start;
  logic [          31:0] np_started;
  logic [          31:0] np_released;
  logic [          31:0] np_pending;

  // Receive errors detected and not yet reported
  logic                  axi_error;

  // Link falls
  logic                  link_up_q;
  logic                  link_fall;
  int                    detect_lag     [ERR_TYPES];
  int                    detect_lag_next[ERR_TYPES];
  logic                  detect_ok;

  // Upstream fence as seen on the handshakes
  logic [UP_FENCE_W-1:0] b_seen;
  logic [UP_FENCE_W-1:0] ar_wr_gap;
  logic [UP_FENCE_W-1:0] ar_msi_gap;
  logic                  ar_wr_early;
  logic                  ar_msi_early;
  logic [UP_FENCE_W-1:0] msi_retired;
  logic [UP_FENCE_W-1:0] msi_pending;
  logic [UP_FENCE_W-1:0] msi_pushes;
  logic [UP_FENCE_W-1:0] msi_parsed;
  logic                  msi_fire;
  logic [UP_FENCE_W-1:0] wr_owed;
  logic [          31:0] reads_out;
  logic [          11:0] ar_first;
  logic [          11:0] ar_last;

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

  // Restart the count while the link is down, because those requests give no pulse
  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) begin
      np_started  <= '0;
      np_released <= '0;
    end else begin
      np_started  <= np_started + 32'(rx_valid && rx_ready && rx_sop && np_start);
      np_released <= np_released + 32'(rx_np_release);
    end
  end

  // Follow the link for the cut of an open TLP
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= 1'b0;
    end else begin
      link_up_q <= link_up;
    end
  end

  assign link_fall = link_up_q && !link_up;

  // Count fence handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_seen    <= '0;
      reads_out <= '0;
    end else begin
      b_seen    <= b_seen + UP_FENCE_W'(b_fire);
      reads_out <= reads_out + 32'(arvalid && arready) - 32'(rvalid && rready && rlast);
    end
  end

  // Retire every MSI-X write once, when accepted or when containment discards it
  // Only a write already on the interrupt output survives a contained cycle.
  assign msi_fire   = msi_valid && msi_ready;
  assign msi_pushes = UP_FENCE_W'(msi_push[0]) + UP_FENCE_W'(msi_push[1]);

  // Count the MSI-X writes that the parser holds for its queue, which msi_seq already counts
  assign msi_parsed = msi_pending + UP_FENCE_W'(msi_held[0]) + UP_FENCE_W'(msi_held[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      msi_retired <= '0;
      msi_pending <= '0;
    end else if (contained) begin
      msi_retired <= msi_retired + msi_pending + msi_pushes - UP_FENCE_W'(msi_valid && !msi_fire);
      msi_pending <= UP_FENCE_W'(msi_valid && !msi_fire);
    end else begin
      msi_retired <= msi_retired + UP_FENCE_W'(msi_fire);
      msi_pending <= msi_pending + msi_pushes - UP_FENCE_W'(msi_fire);
    end
  end

  assign wr_owed = wr_seq - bresp_count;
  assign ar_wr_gap = b_seen - ar_wr_fence;
  assign ar_msi_gap = msi_retired - ar_msi_fence;

  // A fence is early only while it is ahead of the count by no more than the writes stamped and
  // not yet answered, which keeps the test valid when a read waited past half the count range
  assign ar_wr_early = (ar_wr_gap != '0) && (UP_FENCE_W'(-ar_wr_gap) <= UP_FENCE_W'(wr_seq - b_seen));
  assign ar_msi_early = (ar_msi_gap != '0) &&
      (UP_FENCE_W'(-ar_msi_gap) <= UP_FENCE_W'(msi_seq - msi_retired));
  assign ar_first = araddr[11:0];
  assign ar_last = araddr[11:0] + {arlen, 5'b11111};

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

  // Track a W beat left waiting for WREADY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_held <= 1'b0;
    end else begin
      w_held <= wvalid && !wready;
    end
  end

  // Track an AR left waiting for ARREADY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 1'b0;
    end else begin
      ar_held <= arvalid && !arready;
    end
  end

  // Follow each detected receive error to its report
  assign axi_error = (bvalid && bready && (bresp != AXI_OKAY)) ||
      (rvalid && rready && (rresp != AXI_OKAY));

  always_comb begin
    detect_ok = 1'b1;
    for (int c = 0; c < ERR_TYPES; c++) begin
      detect_lag_next[c] = detect_lag[c] + int'(screen_detect[c] || cpl_detect[c]) -
          int'(parse_evt[c]);
      if ((detect_lag_next[c] < 0) || (detect_lag_next[c] > DETECT_IN_FLIGHT)) begin
        detect_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < ERR_TYPES; c++) begin
      detect_lag[c] <= rst_n ? detect_lag_next[c] : 0;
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
  // The data link layer withdraws a waiting beat when link_up falls, so the first cycle with
  // link_up low is exempt from the valid and ready rule.
  a_rx_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=>
      rx_valid || link_fall)
  else $error("odr_rx: rx_valid withdrawn before rx_ready");
  c_rx_rx_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready);

  a_rx_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_ready |=> link_fall ||
      $stable(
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

  // No host memory written from a beat first offered in containment
  a_rx_w_contained :
  assert property (@(posedge clk) disable iff (!rst_n) contained && wvalid && !w_held |->
      (wstrb == '0))
  else $error("odr_rx: W beat first offered in containment with strobes %0h", wstrb);
  c_rx_w_contained :
  cover property (@(posedge clk) disable iff (!rst_n) contained && wvalid && !w_held);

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

  // AR handshake and shape
  a_rx_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else $error("odr_rx: arvalid withdrawn before arready");
  c_rx_ar_hold :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready);

  a_rx_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("odr_rx: AR payload changed while stalled");
  c_rx_ar_stable :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && !arready ##1 arvalid);

  // No host memory read from an AR first offered in containment
  a_rx_ar_contained :
  assert property (@(posedge clk) disable iff (!rst_n) contained && arvalid |-> ar_held)
  else $error("odr_rx: AR addr %0h first offered in containment", araddr);
  c_rx_ar_contained :
  cover property (@(posedge clk) disable iff (!rst_n) contained && arvalid && ar_held);

  a_rx_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> (arid == '0) && (arsize == DMA_SIZE) && (arburst == AXI_BURST_INCR) &&
      (araddr[4:0] == '0) && (ar_first[11:8] == ar_last[11:8]))
  else $error("odr_rx: AR addr %0h len %0d crosses 256 bytes or has a wrong shape", araddr, arlen);
  c_rx_ar_shape :
  cover property (@(posedge clk) disable iff (!rst_n) arvalid && arready && (arlen == 8'd7));

  a_rx_reads_out :
  assert property (@(posedge clk) disable iff (!rst_n) reads_out <= DMA_RD_OUTSTANDING)
  else $error("odr_rx: %0d reads outstanding", reads_out);
  c_rx_reads_out :
  cover property (@(posedge clk) disable iff (!rst_n) reads_out > 32'd8);

  // No AR before every earlier BRESP and accepted MSI-X write
  a_rx_ar_fence :
  assert property (@(posedge clk) disable iff (!rst_n) ar_issue |-> !ar_wr_early && !ar_msi_early)
  else $error("odr_rx: AR issued %0d BRESPs and %0d MSI-X writes early", -ar_wr_gap, -ar_msi_gap);
  c_rx_ar_fence :
  cover property (@(posedge clk) disable iff (!rst_n) ar_issue && (ar_wr_fence == b_seen) &&
      (ar_wr_fence != '0));

  // A head through its fence is never held by it again
  a_rx_msi_fence_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      msi_head_valid && msi_reached && !msi_head_ready && !contained && !release_pulse |=>
      msi_reached)
  else $error("odr_rx: MSI-X head held by its fence after passing it");
  c_rx_msi_fence_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      msi_head_valid && msi_reached && msi_valid && !msi_ready);

  a_rx_np_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      (np_wr_passed <= np_count) && (np_msi_passed <= np_count))
  else
    $error(
        "odr_rx: %0d and %0d NP requests marked with %0d queued",
        np_wr_passed,
        np_msi_passed,
        np_count
    );
  c_rx_np_marks :
  cover property (@(posedge clk) disable iff (!rst_n) np_wr_passed > NP_CNT_W'(1));

  a_rx_plan_fence_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_req_valid && plan_fence_ok && !plan_finish && !contained && !release_pulse |=>
      plan_fence_ok)
  else $error("odr_rx: read request held by its fence after passing it");
  c_rx_plan_fence_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan_req_valid && plan_fence_ok && !ar_issue && !plan_finish);

  // Fence counts keep pace with the sequence numbers stamped into requests
  a_rx_msi_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (msi_count == msi_retired) && (msi_seq - msi_count == msi_parsed))
  else
    $error(
        "odr_rx: MSI-X count %0d and sequence %0d with %0d retired and %0d pending",
        msi_count,
        msi_seq,
        msi_retired,
        msi_parsed
    );
  c_rx_msi_retire :
  cover property (@(posedge clk) disable iff (!rst_n) contained && (msi_pending > UP_FENCE_W'(1)));

  a_rx_bresp_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bresp_count == b_seen) && !wr_owed[UP_FENCE_W-1])
  else
    $error(
        "odr_rx: BRESP count %0d with write sequence %0d and %0d BRESPs taken",
        bresp_count,
        wr_seq,
        b_seen
    );
  c_rx_bresp_count :
  cover property (@(posedge clk) disable iff (!rst_n) wr_owed > UP_FENCE_W'(8));

  // Nothing of the fences is left owed at a release
  a_rx_release_fence :
  assert property (@(posedge clk) disable iff (!rst_n) release_pulse |->
      (wr_owed == '0) && (msi_seq - msi_count == UP_FENCE_W'(msi_valid)))
  else
    $error(
        "odr_rx: released with %0d BRESPs and %0d MSI-X writes owed", wr_owed, msi_seq - msi_count
    );
  c_rx_release_fence :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse && msi_valid && !msi_ready);

  // R handshake, driven by the slave
  a_rx_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid)
  else $error("odr_rx: rvalid withdrawn before rready");
  c_rx_r_hold :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && !rready);

  // Completion buffer reservation never above 16 KiB
  a_rx_cbuf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_words <= CBUF_CNT_W'(CBUF_WORDS))
  else $error("odr_rx: completion buffer reports %0d free words", free_words);
  c_rx_cbuf_bound :
  cover property (@(posedge clk) disable iff (!rst_n) free_words < CBUF_CNT_W'(8));

  a_rx_cbuf_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_issue |-> (CBUF_CNT_W'(seg_words) <= free_words))
  else $error("odr_rx: %0d words reserved with %0d free", seg_words, free_words);
  c_rx_cbuf_reserve :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_issue && (CBUF_CNT_W'(seg_words) == free_words));

  // Receive NP queue
  a_rx_np_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (np_push != '0) |-> np_room[0] && ((np_push != 2'b11) || np_room[1]))
  else $error("odr_rx: NP request pushed into a full queue");
  c_rx_np_room :
  cover property (@(posedge clk) disable iff (!rst_n) np_push == 2'b11);

  a_rx_np_count :
  assert property (@(posedge clk) disable iff (!rst_n) np_count <= NP_CNT_W'(RX_NP_DEPTH))
  else $error("odr_rx: %0d NP requests queued", np_count);
  c_rx_np_count :
  cover property (@(posedge clk) disable iff (!rst_n) np_count >= NP_CNT_W'(8));

  // No queued request is flushed by a release without its discard
  a_rx_release_np :
  assert property (@(posedge clk) disable iff (!rst_n) release_pulse |-> (np_count == '0))
  else $error("odr_rx: release flushed %0d queued NP requests", np_count);
  c_rx_release_np :
  cover property (@(posedge clk) disable iff (!rst_n) release_pulse && $past(np_count != '0, 8));

  // Interrupt and completion handshakes
  a_rx_msi_hold :
  assert property (@(posedge clk) disable iff (!rst_n) msi_valid && !msi_ready |=> msi_valid &&
      $stable(
      {msi_addr, msi_data}
  ))
  else $error("odr_rx: MSI-X write withdrawn or changed before msi_ready");
  c_rx_msi_hold :
  cover property (@(posedge clk) disable iff (!rst_n) msi_valid && !msi_ready);

  a_rx_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> cpl_valid &&
      $stable(
      {cpl_data, cpl_sop, cpl_eop, cpl_eop_dw}
  ))
  else $error("odr_rx: CplD beat withdrawn or changed before ready");
  c_rx_cpl_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready);

  a_rx_cplin_hold :
  assert property (@(posedge clk) disable iff (!rst_n) cplin_valid && !cplin_ready |=>
      cplin_valid && $stable(
      {cplin_sop, cplin_eop, cplin_data}
  ))
  else $error("odr_rx: completion beat to the tracker withdrawn or changed before ready");
  c_rx_cplin_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cplin_valid && cplin_sop && !cplin_eop);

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
  cover property (@(posedge clk) disable iff (!rst_n) np_pending > 32'd8);

  // Error pulses follow a parsed beat and carry its header
  a_rx_err_take :
  assert property (@(posedge clk) disable iff (!rst_n) (parse_evt != '0) |-> $past(
      parse_take
  ) && parse_hdr_valid)
  else $error("odr_rx: receive error pulse %0h with no beat parsed", parse_evt);
  c_rx_err_take :
  cover property (@(posedge clk) disable iff (!rst_n) parse_evt[ERR_MALFORMED] &&
      (parse_evt != (ERR_TYPES'(1) << ERR_MALFORMED)));

  // Detect receive errors in their error cycle
  a_rx_detect_beat :
  assert property (@(posedge clk) disable iff (!rst_n) (rx_detect & ~AXI_CODE) != '0 |->
      rx_valid && rx_ready && (rx_sop || rx_eop))
  else $error("odr_rx: receive error %0h detected with no start or end beat taken", rx_detect);
  c_rx_detect_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rx_detect[ERR_MALFORMED] && !rx_eop);

  a_rx_detect_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rx_detect & ~AXI_CODE) == ((screen_detect | cpl_detect) & ~AXI_CODE))
  else
    $error(
        "odr_rx: trigger codes %0h, screen %0h and completion codes %0h",
        rx_detect,
        screen_detect,
        cpl_detect
    );
  c_rx_detect_merge :
  cover property (@(posedge clk) disable iff (!rst_n) screen_detect[ERR_POISONED] &&
      cpl_detect[ERR_POISONED]);

  // Judge a completion only in its start beat, with one outcome
  a_rx_detect_cpl :
  assert property (@(posedge clk) disable iff (!rst_n) (cpl_detect != '0) |->
      rx_valid && rx_ready && rx_sop && (!cpl_detect[ERR_CPL_UNEXP] ||
      (cpl_detect == (ERR_TYPES'(1) << ERR_CPL_UNEXP))))
  else $error("odr_rx: completion codes %0h outside a start beat or with unexpected", cpl_detect);
  c_rx_detect_cpl :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_detect[ERR_CPL_UR] && rx_eop);

  a_rx_detect_axi :
  assert property (@(posedge clk) disable iff (!rst_n) rx_detect[ERR_AXI_RESP] == axi_error)
  else
    $error(
        "odr_rx: AXI error detect %0b with error handshake %0b", rx_detect[ERR_AXI_RESP], axi_error
    );
  c_rx_detect_axi :
  cover property (@(posedge clk) disable iff (!rst_n) rvalid && rready && (rresp != AXI_OKAY));

  a_rx_detect_report :
  assert property (@(posedge clk) disable iff (!rst_n) detect_ok)
  else $error("odr_rx: receive error reports out of step with the errors detected at the input");
  c_rx_detect_report :
  cover property (@(posedge clk) disable iff (!rst_n) rx_detect[ERR_MSG_FATAL] && !parse_take);

  // End the open TLP at a fall of link_up
  // Only a TLP that starts in the cycle of the fall stays open in the screen. With no beat from
  // before the fall in the receive register, the parser is cut one cycle later.
  a_rx_cut_screen :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_fall && !(rx_valid && rx_ready && rx_sop) |=> !screen_open)
  else $error("odr_rx: screen still in a TLP after a link down");
  c_rx_cut_screen :
  cover property (@(posedge clk) disable iff (!rst_n) link_fall && screen_open);

  a_rx_cut_parse :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_fall && !parse_valid && !(rx_valid && rx_ready && rx_sop) |-> ##2 !parse_open)
  else $error("odr_rx: parser still in a TLP after a link down with no beat waiting");
  c_rx_cut_parse :
  cover property (@(posedge clk) disable iff (!rst_n) link_fall && parse_open);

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

  // Open a write only once the one before it has every beat out, its last one at the latest
  a_rx_open_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_push |-> (write_beats == '0) || ((write_beats == AXI_LEN_W'(1)) && old_push))
  else $error("odr_rx: write opened with %0d beats of the one before it owed", write_beats);
  c_rx_open_owed :
  cover property (@(posedge clk) disable iff (!rst_n) open_push && old_push && contained);

endmodule

bind odr_rx odr_rx_checker u_rx_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rx_valid       (rx.valid),
    .rx_ready       (rx.ready),
    .rx_data        (rx.data),
    .rx_sop         (rx.sop),
    .rx_sop_pos     (rx.sop_pos),
    .rx_eop         (rx.eop),
    .rx_eop_dw      (rx.eop_dw),
    .awid           (dma.awid),
    .awaddr         (dma.awaddr),
    .awlen          (dma.awlen),
    .awsize         (dma.awsize),
    .awburst        (dma.awburst),
    .awvalid        (dma.awvalid),
    .awready        (dma.awready),
    .wdata          (dma.wdata),
    .wstrb          (dma.wstrb),
    .wlast          (dma.wlast),
    .wvalid         (dma.wvalid),
    .wready         (dma.wready),
    .bid            (dma.bid),
    .bresp          (dma.bresp),
    .bvalid         (dma.bvalid),
    .bready         (dma.bready),
    .arid           (dma.arid),
    .araddr         (dma.araddr),
    .arlen          (dma.arlen),
    .arsize         (dma.arsize),
    .arburst        (dma.arburst),
    .arvalid        (dma.arvalid),
    .arready        (dma.arready),
    .rresp          (dma.rresp),
    .rvalid         (dma.rvalid),
    .rready         (dma.rready),
    .rlast          (dma.rlast),
    .link_up        (link_up),
    .rx_np_release  (rx_np_release),
    .parse_take     (u_parse.take),
    .parse_evt      (u_parse.err_evt),
    .parse_hdr_valid(u_parse.err_hdr_valid),
    .rx_detect      (ctl.rx_detect),
    .screen_detect  (u_screen.detect),
    .cpl_detect     (u_screen.cpl_detect),
    .screen_open    (u_screen.u_frame.tlp_open),
    .parse_open     (u_parse.u_frame.tlp_open),
    .parse_valid    (in_valid),
    .old_go         (u_dma.old_go),
    .write_open     (u_dma.write_open),
    .write_filled   (u_dma.write_filled),
    .open_push      (u_dma.open_push),
    .write_beats    (u_dma.write_beats),
    .old_push       ((u_dma.w_push || u_dma.cpl_push) && !u_dma.from_new),
    .np_push        (u_rd.np_push),
    .np_room        (u_rd.np_room),
    .np_count       (u_rd.u_queue.np_count),
    .ar_issue       (u_rd.u_plan.issue),
    .ar_wr_fence    (u_rd.u_plan.req_wr_fence),
    .ar_msi_fence   (u_rd.u_plan.req_msi_fence),
    .free_words     (u_rd.u_plan.free_words),
    .seg_words      (u_rd.u_plan.seg_words),
    .msi_push       (u_parse.msi_push),
    .msi_held       (u_parse.hand_msi_push),
    .msi_head_valid (u_msi.head_valid),
    .msi_head_ready (u_msi.head_ready),
    .msi_reached    (u_msi.reached),
    .np_wr_passed   (u_rd.u_queue.passed[0]),
    .np_msi_passed  (u_rd.u_queue.passed[1]),
    .plan_req_valid (u_rd.u_plan.req_valid),
    .plan_fence_ok  (u_rd.u_plan.fence_ok),
    .plan_finish    (u_rd.u_plan.req_finish),
    .wr_seq         (u_parse.wr_seq),
    .msi_seq        (u_parse.msi_seq),
    .bresp_count    (bresp_count),
    .msi_count      (msi_count),
    .msi_valid      (msi.valid),
    .msi_ready      (msi.ready),
    .msi_addr       (msi.addr),
    .msi_data       (msi.data),
    .cpl_valid      (cpl_tlp.valid),
    .cpl_ready      (cpl_tlp.ready),
    .cpl_data       (cpl_tlp.data),
    .cpl_sop        (cpl_tlp.sop),
    .cpl_eop        (cpl_tlp.eop),
    .cpl_eop_dw     (cpl_tlp.eop_dw),
    .cplin_valid    (cplin.valid),
    .cplin_ready    (cplin.ready),
    .cplin_sop      (cplin.sop),
    .cplin_eop      (cplin.eop),
    .cplin_data     (cplin.data),
    .contained      (ctl.contained),
    .release_pulse  (ctl.release_pulse)
);
