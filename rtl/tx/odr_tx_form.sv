// TLP formation and output stage

module odr_tx_form
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  flag_valid,
    output logic                  flag_ready,
    input  logic                  flag_used,
    input  logic                  data_valid,
    output logic                  data_ready,
    input  logic     [LINE_W-1:0] data,
    input  logic                  req_valid,
    output logic                  req_ready,
    input  tx_req_t               req,
    output logic                  out_valid,
    input  logic                  out_ready,
    output tx_beat_t              out_beat,
    output logic                  busy,
    output logic                  taken,
    output logic                  idle
);

  // Let descriptors run ahead by a full ring of the large build, so that a run can chain every
  // committed line. The planner waits for descriptors that are on their way, so a depth below
  // WCB_LINES could block one of them behind the flags and hang the port.
  localparam int FLAG_DEPTH = 32;
  localparam int FLAG_CNT_W = $clog2(FLAG_DEPTH + 1);
  localparam int HALF_W = LINE_W / 2;
  localparam int END_W = POS_W + 1;

  // Line flags, one per descriptor, in data order
  logic                                  head_valid;
  logic                                  head_used;
  logic                                  head_pop;
  // The flag count is not needed, the ready signal is enough
  // verilator lint_off UNUSEDSIGNAL
  logic    [ FLAG_CNT_W-1:0]             flag_count;
  // verilator lint_on UNUSEDSIGNAL

  // Window of two lines
  logic    [            1:0]             win_valid;
  logic    [            1:0][LINE_W-1:0] win_data;
  logic                                  take;
  logic    [            1:0]             win_keep;
  logic                                  fill_low;
  logic                                  fill_high;

  // Sequencer
  logic                                  first;
  logic    [      POS_W-1:0]             pos;
  logic    [      LEN_W-1:0]             rem;
  logic    [            2:0]             hdr_dws;
  logic    [   DW_IDX_W-1:0]             offset;
  logic    [   DW_IDX_W-1:0]             shift;
  logic                                  behind;
  logic    [            3:0]             cap;
  logic    [      LEN_W-1:0]             remaining;
  logic                                  last;
  logic    [            3:0]             count;
  logic    [      END_W-1:0]             beat_start;
  logic    [      END_W-1:0]             beat_end;
  logic                                  need_next;
  logic                                  pass_line;
  logic                                  pop_one;
  logic                                  pop_two;
  logic    [            1:0]             cur_idx;
  logic    [     HALF_W-1:0]             cur_half;
  logic    [     HALF_W-1:0]             carry_half;
  logic                                  data_ok;
  logic                                  go;

  // Beat register ahead of the rotator
  logic                                  beat_valid;
  logic                                  beat_advance;
  logic                                  beat_load;
  logic    [     DATA_W-1:0]             beat_cur;
  logic    [   DW_IDX_W-1:0]             beat_shift;
  logic                                  beat_sop;
  logic                                  beat_eop;
  logic    [   DW_IDX_W-1:0]             beat_eop_dw;
  logic                                  beat_hdr4;
  logic    [    HDR_DWS-1:0][      31:0] beat_hdr;
  logic    [RUN_LINES_W-1:0]             beat_lines;
  logic    [  FC_DATA_W-1:0]             beat_need;
  tx_evt_t                               beat_evt;

  logic    [     DATA_W-1:0]             rotated;
  logic    [     DATA_W-1:0]             beat_data;

  odr_fifo #(
      .WIDTH(1),
      .DEPTH(FLAG_DEPTH)
  ) u_flag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (flag_valid),
      .in_ready (flag_ready),
      .in_data  (flag_used),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_used),
      .count    (flag_count)
  );

  // Take line data, dropping lines without bytes
  assign data_ready = head_valid && (!head_used || !win_valid[1]) && !flush;
  assign head_pop   = data_valid && data_ready;
  assign take       = head_pop && head_used;

  // Place the request in the beat stream
  assign hdr_dws    = req.hdr4 ? 3'd4 : 3'd3;
  assign offset     = req.start[DW_IDX_W-1:0];
  assign shift      = hdr_dws - offset;
  assign behind     = (offset > hdr_dws);
  assign cap        = first ? 4'(DW_PER_BEAT) - 4'(hdr_dws) : 4'(DW_PER_BEAT);
  assign remaining  = first ? req.len : rem;
  assign last       = (remaining <= LEN_W'(cap));
  assign count      = last ? remaining[3:0] : cap;
  assign beat_start = first ? END_W'(req.start) : END_W'(pos);
  assign beat_end   = beat_start + END_W'(count);
  assign need_next  = (beat_end > END_W'(LINE_DWS));
  assign pass_line  = (beat_end >= END_W'(LINE_DWS));
  assign pop_one    = pass_line || (last && req.line_last);
  assign pop_two    = last && req.line_last && need_next;

  // Pick the half line for the top of the beat
  always_comb begin
    if (first) begin
      cur_idx = {1'b0, req.start[POS_W-1]} + {1'b0, behind};
    end else begin
      cur_idx = 2'((END_W'(pos) + END_W'(shift)) >> DW_IDX_W);
    end
    case (cur_idx)
      2'd0: cur_half = win_data[0][0+:HALF_W];
      2'd1: cur_half = win_data[0][HALF_W+:HALF_W];
      default: cur_half = win_data[1][0+:HALF_W];
    endcase
    carry_half = win_data[0][HALF_W*req.start[POS_W-1]+:HALF_W];
  end

  assign data_ok      = win_valid[0] && (!need_next || win_valid[1]);
  assign beat_advance = beat_valid && out_ready;
  assign beat_load    = !beat_valid || beat_advance;
  assign go           = req_valid && data_ok && beat_load && !flush;
  assign req_ready    = go && last;

  // Report a TLP with more beats left than the request pipeline takes to refill
  assign busy         = !first && (rem > LEN_W'(4 * DW_PER_BEAT));

  // Sequencer state
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      first <= 1'b1;
      pos   <= '0;
      rem   <= '0;
    end else if (go) begin
      first <= last;
      pos   <= POS_W'(beat_end);
      rem   <= remaining - LEN_W'(count);
    end
  end

  // Line window
  always_comb begin
    win_keep = win_valid;
    if (go && pop_two) begin
      win_keep = 2'b00;
    end else if (go && pop_one) begin
      win_keep = {1'b0, win_valid[1]};
    end
    fill_low  = take && !win_keep[0];
    fill_high = take && win_keep[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      win_valid <= '0;
    end else begin
      win_valid <= win_keep | {fill_high, fill_low};
    end
  end

  always_ff @(posedge clk) begin
    if (fill_low) begin
      win_data[0] <= data;
    end else if (go && pop_one && !pop_two) begin
      win_data[0] <= win_data[1];
    end
    if (fill_high) begin
      win_data[1] <= data;
    end
  end

  // Beat register
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid <= 1'b0;
    end else if (beat_load) begin
      beat_valid <= go;
    end
  end

  always_ff @(posedge clk) begin
    if (go) begin
      beat_cur    <= cur_half;
      beat_shift  <= shift;
      beat_sop    <= first;
      beat_eop    <= last;
      beat_eop_dw <= (first ? hdr_dws : 3'd0) + 3'(count) - 3'd1;
      beat_hdr4   <= req.hdr4;
      beat_lines  <= last ? req.lines : '0;
      beat_need   <= req.need;
      beat_evt    <= req.evt;
      if (first) begin
        beat_hdr <= req.hdr;
      end
    end
  end

  // Move line data behind the header, preloading the carry when the first payload DW sits
  // above the header end of its half line
  odr_dw_rotate u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift       (beat_shift),
      .cur         (beat_cur),
      .step        (beat_advance),
      .preload     (go && first && behind),
      .preload_data(carry_half),
      .out         (rotated)
  );

  // Insert the header and clear DWs past the end
  always_comb begin
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      if (beat_sop && ((k < 3) || (beat_hdr4 && (k == 3)))) begin
        beat_data[32*k+:32] = beat_hdr[k%HDR_DWS];
      end else if (beat_eop && (DW_IDX_W'(k) > beat_eop_dw)) begin
        beat_data[32*k+:32] = '0;
      end else begin
        beat_data[32*k+:32] = rotated[32*k+:32];
      end
    end
  end

  always_comb begin
    out_beat        = '0;
    out_beat.data   = beat_data;
    out_beat.sop    = beat_sop;
    out_beat.eop    = beat_eop;
    out_beat.eop_dw = beat_eop_dw;
    out_beat.src    = SRC_P;
    out_beat.need   = beat_need;
    out_beat.lines  = beat_lines;
    out_beat.evt    = beat_evt;
  end

  assign out_valid = beat_valid;
  assign taken     = take;
  assign idle      = first && !beat_valid && (win_valid == '0) && !head_valid;

endmodule
