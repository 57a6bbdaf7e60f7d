// DMA write engine

module odr_rx_dma
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  rx_beat_t                   in_beat,
    input  logic                       contained,
    output logic                       cpl_push,
    input  logic                       cpl_ready,
    output logic                       cpl_final,
    output logic     [     DATA_W-1:0] cpl_data,
    output logic     [DW_PER_BEAT-1:0] cpl_dw_en,
    output logic     [   AXI_ID_W-1:0] m_axi_awid,
    output logic     [     ADDR_W-1:0] m_axi_awaddr,
    output logic     [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic     [            2:0] m_axi_awsize,
    output logic     [            1:0] m_axi_awburst,
    output logic     [            3:0] m_axi_awcache,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic     [     DATA_W-1:0] m_axi_wdata,
    output logic     [     STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic     [            1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic     [    FENCE_W-1:0] b_count,
    output logic                       idle,
    output logic                       err_axi_resp
);

  localparam int W_ENTRY_W = 1 + STRB_W + DATA_W;
  localparam int AW_ENTRY_W = (ADDR_W - 2) + AXI_LEN_W;
  localparam logic [BEAT_DW_W-1:0] BEAT_DWS = BEAT_DW_W'(DW_PER_BEAT);

  // Write in progress
  logic [     DW_IDX_W-1:0] write_shift;
  logic [     DW_IDX_W-1:0] write_first_lane;
  logic [     DW_IDX_W-1:0] write_last_lane;
  logic [              3:0] write_first_be;
  logic [              3:0] write_last_be;
  logic                     write_first;
  logic                     write_open;
  logic                     write_cpl;
  logic [    AXI_LEN_W-1:0] write_beats;
  logic [    BEAT_DW_W-1:0] write_filled;
  logic                     old_done;

  // Step selection
  logic                     tail;
  logic                     old_go;
  logic                     new_go;
  logic                     old_emit;
  logic                     old_tail;
  logic                     new_emit;
  logic                     split;
  logic                     emit;
  logic                     from_new;
  logic                     advance;
  logic                     take;
  logic                     tail_take_ok;
  logic                     carry_step;
  logic [    BEAT_DW_W-1:0] old_filled;
  logic [    BEAT_DW_W-1:0] new_filled;

  // Emitted beat
  logic [     DW_IDX_W-1:0] beat_shift;
  logic [    BEAT_DW_W-1:0] beat_filled;
  logic                     beat_first;
  logic                     beat_final;
  logic [     DW_IDX_W-1:0] beat_first_lane;
  logic [     DW_IDX_W-1:0] beat_last_lane;
  logic [              3:0] beat_first_be;
  logic [              3:0] beat_last_be;
  logic [       DATA_W-1:0] beat_data;
  logic [       STRB_W-1:0] beat_strb;

  // Queues and counters
  logic                     w_push;
  logic                     w_in_ready;
  logic                     w_out_valid;
  logic [    W_ENTRY_W-1:0] w_out_data;
  logic                     aw_push;
  logic                     aw_in_ready;
  logic                     aw_out_valid;
  logic [   AW_ENTRY_W-1:0] aw_out_data;
  logic                     aw_room;
  logic                     aw_fire;
  logic                     b_fire;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [OUTSTANDING_W-1:0] outstanding_next;
  logic                     beat_cpl;
  logic                     out_ready;
  logic                     new_room;
  logic                     open_push;

  // Offered W beat
  logic                     w_out_last;
  logic [       STRB_W-1:0] w_out_strb;
  logic                     w_held;
  logic                     w_held_masked;
  logic                     w_mask;

  function automatic logic [BEAT_DW_W-1:0] less_beat(input logic [BEAT_DW_W-1:0] filled);
    return (filled > BEAT_DWS) ? filled - BEAT_DWS : '0;
  endfunction

  // Choose the step for this cycle
  // The tail also runs in the first contained cycle, while write_open is still set, because
  // old_go is already masked then. Otherwise a beat that ends the open write and starts the next
  // one would be taken without the write's last beat.
  assign tail = (write_beats != '0) && (!write_open || contained);
  assign old_go = in_valid && in_beat.old_wr && !old_done && !contained;
  assign new_go = in_valid && in_beat.new_wr;
  assign old_emit = old_go && (write_beats != '0);
  assign old_tail = old_go && in_beat.old_end && ((write_beats - AXI_LEN_W'(old_emit)) != '0);
  assign new_emit = new_go && !in_beat.wr.late_start;

  // Two W beats from one receive beat, or a tail that still needs the old write, take the
  // old part in a cycle of its own while the new part waits.
  assign split = !tail && old_go && new_go && ((old_emit && new_emit) || old_tail);

  assign emit = tail || old_emit || (new_emit && !split);
  assign from_new = !tail && !split && new_emit;
  assign tail_take_ok = !new_go || ((write_beats == AXI_LEN_W'(1)) && !new_emit);

  // Completion data goes to the tracker instead of the W channel
  assign beat_cpl = from_new ? in_beat.new_cpl : write_cpl;
  assign out_ready = beat_cpl ? cpl_ready : w_in_ready;
  assign new_room = in_beat.new_cpl || aw_in_ready;

  always_comb begin
    if (tail || split) begin
      advance = out_ready;
      take = tail && in_valid && out_ready && tail_take_ok && (!new_go || new_room);
    end else begin
      advance = in_valid && (!emit || out_ready) && (!new_go || new_room);
      take = advance;
    end
  end

  assign in_ready = take;
  assign w_push = emit && advance && !beat_cpl;
  assign cpl_push = emit && advance && beat_cpl;
  assign open_push = new_go && take;
  assign aw_push = open_push && !in_beat.new_cpl;
  assign carry_step = take || (split && advance);

  // Lanes filled so far in the beat being built
  assign old_filled = write_filled + in_beat.old_count;
  assign new_filled = BEAT_DW_W'(in_beat.wr.first_lane) + in_beat.new_count;

  always_comb begin
    if (from_new) begin
      beat_shift      = in_beat.wr.shift;
      beat_filled     = new_filled;
      beat_first      = 1'b1;
      beat_final      = (in_beat.wr.awlen == '0);
      beat_first_lane = in_beat.wr.first_lane;
      beat_last_lane  = in_beat.wr.last_lane;
      beat_first_be   = in_beat.wr.first_be;
      beat_last_be    = in_beat.wr.last_be;
    end else begin
      beat_shift      = write_shift;
      beat_filled     = tail ? write_filled : old_filled;
      beat_first      = write_first;
      beat_final      = (write_beats == AXI_LEN_W'(1));
      beat_first_lane = write_first_lane;
      beat_last_lane  = write_last_lane;
      beat_first_be   = write_first_be;
      beat_last_be    = write_last_be;
    end
  end

  // Realign the payload onto its address lanes
  odr_dw_rotate u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift       (beat_shift),
      .cur         (in_beat.data),
      .step        (carry_step),
      .preload     (1'b0),
      .preload_data('0),
      .out         (beat_data)
  );

  // Strobe the received lanes of the write
  always_comb begin
    for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
      logic [3:0] lane_be;
      lane_be = 4'hF;
      if (beat_first && (DW_IDX_W'(lane) == beat_first_lane)) begin
        lane_be = lane_be & beat_first_be;
      end
      if (beat_final && (DW_IDX_W'(lane) == beat_last_lane)) begin
        lane_be = lane_be & beat_last_be;
      end
      if ((BEAT_DW_W'(lane) >= beat_filled) ||
          (beat_first && (DW_IDX_W'(lane) < beat_first_lane))) begin
        lane_be = 4'h0;
      end
      // Finish writes in containment with nothing enabled
      if (contained) begin
        lane_be = 4'h0;
      end
      beat_strb[4*lane+:4] = lane_be;
      cpl_dw_en[lane] = |lane_be;
    end
  end

  assign cpl_final = beat_final;
  assign cpl_data  = beat_data;

  // Update the write in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_shift      <= '0;
      write_first_lane <= '0;
      write_last_lane  <= '0;
      write_first_be   <= '0;
      write_last_be    <= '0;
      write_first      <= 1'b0;
      write_open       <= 1'b0;
      write_cpl        <= 1'b0;
      write_beats      <= '0;
      write_filled     <= '0;
      old_done         <= 1'b0;
    end else begin
      if (tail && advance) begin
        write_beats  <= write_beats - 1'b1;
        write_filled <= '0;
        write_first  <= 1'b0;
      end

      if (old_go && !tail && advance) begin
        write_beats  <= write_beats - AXI_LEN_W'(old_emit);
        write_filled <= old_emit ? less_beat(old_filled) : old_filled;
        write_first  <= write_first && !old_emit;
        write_open   <= !in_beat.old_end;
      end

      if (open_push) begin
        write_cpl        <= in_beat.new_cpl;
        write_shift      <= in_beat.wr.shift;
        write_first_lane <= in_beat.wr.first_lane;
        write_last_lane  <= in_beat.wr.last_lane;
        write_first_be   <= in_beat.wr.first_be;
        write_last_be    <= in_beat.wr.last_be;
        write_first      <= !new_emit;
        write_open       <= !in_beat.new_end;
        write_beats      <= in_beat.wr.awlen + AXI_LEN_W'(!new_emit);
        write_filled     <= new_emit ? less_beat(new_filled) : new_filled;
      end

      if (take) begin
        old_done <= 1'b0;
      end else if (split && advance) begin
        old_done <= 1'b1;
      end

      // Close the open write in containment so its last beats go out as a tail
      if (contained) begin
        write_open <= 1'b0;
      end
    end
  end

  // W buffer
  odr_fifo #(
      .WIDTH(W_ENTRY_W),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (w_push),
      .in_ready (w_in_ready),
      .in_data  ({beat_final, beat_strb, beat_data}),
      .out_valid(w_out_valid),
      .out_ready(m_axi_wready),
      .out_data (w_out_data),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // W is not held back for its AW. A slave may wait for WVALID before it raises AWREADY.
  // Qualify WLAST with WVALID, so that it is known from reset on. The W buffer is not reset.
  assign m_axi_wvalid = w_out_valid;
  assign {w_out_last, w_out_strb, m_axi_wdata} = w_out_data;
  assign m_axi_wlast = w_out_valid && w_out_last;

  // Zero the strobes of beats first offered in containment
  // Beats buffered before the trigger are masked here on their way out, while a beat already
  // offered keeps its strobes until WREADY, as AXI requires.
  assign w_mask = w_held ? w_held_masked : contained;
  assign m_axi_wstrb = w_mask ? '0 : w_out_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_held        <= 1'b0;
      w_held_masked <= 1'b0;
    end else begin
      w_held        <= m_axi_wvalid && !m_axi_wready;
      w_held_masked <= w_mask;
    end
  end

  // AW queue, issued up to the outstanding limit
  odr_fifo #(
      .WIDTH(AW_ENTRY_W),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  ({in_beat.wr.addr, in_beat.wr.awlen}),
      .out_valid(aw_out_valid),
      .out_ready(m_axi_awready && aw_room),
      .out_data (aw_out_data),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign aw_room = (outstanding < OUTSTANDING_W'(DMA_WR_OUTSTANDING));
  assign m_axi_awvalid = aw_out_valid && aw_room;
  assign m_axi_awaddr = {aw_out_data[AW_ENTRY_W-1:AXI_LEN_W], 2'b00};
  assign m_axi_awlen = aw_out_data[AXI_LEN_W-1:0];
  assign m_axi_awid = '0;
  assign m_axi_awsize = DMA_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = DMA_CACHE;

  // Outstanding writes and the BRESP fence
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign outstanding_next = outstanding + OUTSTANDING_W'(aw_fire) - OUTSTANDING_W'(b_fire);

  // Take a BRESP only while a write is outstanding, to keep the fence count behind the AWs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding  <= '0;
      b_count      <= '0;
      m_axi_bready <= 1'b0;
      err_axi_resp <= 1'b0;
    end else begin
      outstanding  <= outstanding_next;
      b_count      <= b_count + FENCE_W'(b_fire);
      m_axi_bready <= (outstanding_next != '0);
      err_axi_resp <= b_fire && (m_axi_bresp != AXI_OKAY);
    end
  end

  assign idle = !write_open && (write_beats == '0) && !w_out_valid && !aw_out_valid &&
      (outstanding == '0);

endmodule
