// CplD former

module odr_rx_cpld_form
  import odr_pkg::*;
  import odr_rx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic          [      15:0] completer_id,
    input  logic                       contained,
    input  logic                       release_pulse,
    // Completions from the walk
    input  logic                       fmt_valid,
    input  rx_cpl_fmt_t                fmt_head,
    output logic                       fmt_pop,
    // Words from the completion buffer
    input  logic                       word_valid,
    input  logic                       word_has_high,
    input  logic                       word_has_low,
    input  logic          [LINE_W-1:0] word_data,
    output logic                       word_pop,
           odr_tlp_if.src              cpl_tlp
);

  localparam int OUT_W = DATA_W + 2 + DW_IDX_W;

  logic                        flush;
  logic                        active;
  rx_cpl_fmt_t                 cur;
  logic         [         7:0] beats_left;
  logic         [         7:0] halves_left;
  logic                        pre;
  logic                        first_beat;
  logic         [         7:0] cur_beats;
  logic         [         7:0] cur_halves;
  logic                        cur_pre;
  logic                        cur_first;
  rx_cpl_fmt_t                 desc;
  logic                        high_next;
  logic         [  DATA_W-1:0] half;
  logic                        need_half;
  logic                        go;
  logic                        emit;
  logic                        use_half;
  logic         [DW_IDX_W-1:0] shift;
  logic         [  DATA_W-1:0] rotated;
  logic         [  DATA_W-1:0] beat_data;
  logic         [DW_IDX_W-1:0] eop_dw;
  logic                        last_beat;
  tlp_dw0_t                    hdr_dw0;
  tlp_cpl_dw1_t                hdr_dw1;
  tlp_cpl_dw2_t                hdr_dw2;
  logic                        out_in_ready;
  logic                        out_valid;
  logic         [   OUT_W-1:0] out_data;

  assign flush = contained || release_pulse;

  // Select the half of the buffer word that goes out next
  assign half = (high_next || !word_has_low) ? word_data[LINE_W-1-:DATA_W] : word_data[DATA_W-1:0];

  // Current completion, taken from the descriptor as it starts
  assign desc = active ? cur : fmt_head;
  assign cur_first = !active;
  assign cur_halves = active ? halves_left : fmt_head.halves;
  assign cur_beats = active ? beats_left : 8'((11'd3 + fmt_head.length + 11'd7) >> 3);
  assign cur_pre = active ? pre : (fmt_head.halves != '0) && (fmt_head.start_lane > 3'd3);

  // Stop at a TLP boundary in containment, and end a TLP in progress with zero data
  assign need_half = !contained && (cur_halves != '0);
  assign go = out_in_ready && (active || (fmt_valid && !contained)) && (!need_half || word_valid);
  assign use_half = go && need_half;
  assign emit = go && !cur_pre;
  assign last_beat = emit && (cur_beats == 8'd1);
  assign fmt_pop = go && !active;
  assign word_pop = use_half && (high_next || !word_has_low || !word_has_high);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      high_next <= 1'b0;
    end else if (use_half) begin
      high_next <= !word_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || release_pulse) begin
      active      <= 1'b0;
      first_beat  <= 1'b0;
      pre         <= 1'b0;
      beats_left  <= '0;
      halves_left <= '0;
    end else if (go) begin
      active      <= !last_beat;
      first_beat  <= cur_pre;
      pre         <= 1'b0;
      beats_left  <= cur_beats - 8'(emit);
      halves_left <= cur_halves - 8'(use_half);
    end
  end

  always_ff @(posedge clk) begin
    if (fmt_pop) begin
      cur <= fmt_head;
    end
  end

  // Move payload DW0 to lane 3, behind the header
  assign shift = 3'd3 - desc.start_lane;

  odr_dw_rotate u_rotate (
      .clk         (clk),
      .rst_n       (rst_n),
      .shift       (shift),
      .cur         (need_half ? half : '0),
      .step        (use_half),
      .preload     (1'b0),
      .preload_data('0),
      .out         (rotated)
  );

  // Completion header
  assign hdr_dw0 = '{
          fmt: desc.has_data ? FMT_3DW_DATA : FMT_3DW_NODATA,
          typ: TYPE_CPL,
          t9: 1'b0,
          tc: desc.tc,
          t8: 1'b0,
          attr2: desc.attr[2],
          ln: 1'b0,
          th: 1'b0,
          td: 1'b0,
          ep: 1'b0,
          attr: desc.attr[1:0],
          at: 2'b00,
          length: desc.length[9:0]
      };
  assign hdr_dw1 = '{
          completer_id: completer_id,
          status: desc.status,
          bcm: 1'b0,
          byte_count: desc.byte_count
      };
  assign hdr_dw2 = '{
          requester_id: desc.requester_id,
          tag: desc.tag,
          rsvd: 1'b0,
          lower_addr: desc.lower_addr
      };

  assign eop_dw = desc.has_data ? DW_IDX_W'(desc.length + 11'd2) : DW_IDX_W'(2);

  // Zero the data of a completion that takes no buffer half, because a start lane of 4 to 7
  // selects the rotator's carry, which still holds the end of the previous CplD.
  always_comb begin
    beat_data = (desc.has_data && (desc.halves != '0) && !contained) ? rotated : '0;
    if (cur_first || first_beat) begin
      beat_data[95:0] = {hdr_dw2, hdr_dw1, hdr_dw0};
    end
    if (last_beat) begin
      for (int lane = 0; lane < DW_PER_BEAT; lane++) begin
        if (DW_IDX_W'(lane) > eop_dw) begin
          beat_data[32*lane+:32] = '0;
        end
      end
    end
  end

  // Output register
  odr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (release_pulse),
      .in_valid (emit),
      .in_ready (out_in_ready),
      .in_data  ({beat_data, cur_first || first_beat, last_beat, eop_dw}),
      .out_valid(out_valid),
      .out_ready(cpl_tlp.ready),
      .out_data (out_data),
      // verilator lint_off PINCONNECTEMPTY
      .count    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign cpl_tlp.valid = out_valid;
  assign {cpl_tlp.data, cpl_tlp.sop, cpl_tlp.eop, cpl_tlp.eop_dw} = out_data;
  assign cpl_tlp.sop_pos = 1'b0;
  assign cpl_tlp.nullify = 1'b0;

endmodule
