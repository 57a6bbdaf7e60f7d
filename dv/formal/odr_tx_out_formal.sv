// Transmit output stage proof harness

module odr_tx_out_formal
  import odr_pkg::*;
  import odr_tx_pkg::*;
#(
    parameter  bit INVARIANTS = 1'b1,
    localparam int GRANTS     = 2,
    localparam int PAYLOAD_W  = FC_DATA_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic contained,
    input logic link_up,

    // Posted beats
    input logic                 p_valid,
    input logic                 p_sop,
    input logic                 p_eop,
    input logic [FC_DATA_W-1:0] p_need,
    input logic                 p_ok,

    // Non-posted requests
    input logic                 np_valid,
    input logic [FC_DATA_W-1:0] np_need,

    // Completion beats
    input logic                 cpl_req,
    input logic                 cpl_valid,
    input logic                 cpl_sop,
    input logic                 cpl_eop,
    input logic [FC_DATA_W-1:0] cpl_need,

    // Transmit stream
    input logic tx_ready
);

  tx_beat_t                                p_beat;
  tx_beat_t                                np_beat;
  tx_beat_t                                cpl_beat;
  logic                                    p_ready;
  logic                                    p_take;
  logic                                    np_take;
  logic                                    cpl_take;
  logic                                    cpl_ready;
  logic     [  SOURCES-1:0]                consume;
  logic     [  SOURCES-1:0][FC_DATA_W-1:0] consume_data;
  logic     [  SOURCES-1:0][ FC_HDR_W-1:0] refund_hdr;
  logic     [  SOURCES-1:0][FC_DATA_W-1:0] refund_data;
  logic                                    tx_valid;
  logic                                    tx_sop;
  logic                                    tx_eop;
  logic                                    tx_nullify;

  logic                                    init_q = 1'b1;
  logic                                    p_stall_q;
  logic                                    cpl_stall_q;
  logic     [PAYLOAD_W-1:0]                p_payload_q;
  logic     [PAYLOAD_W-1:0]                cpl_payload_q;
  logic                                    p_inside_q;
  logic                                    cpl_inside_q;
  logic                                    link_down_q;

  // Drive the unit as the transmit unit does
  // No credit term reads the beat data, lines, tag or event fields, so they are tied to zero and
  // the 256-bit data path drops out of the model.
  always_comb begin
    p_beat        = '0;
    p_beat.sop    = p_sop;
    p_beat.eop    = p_eop;
    p_beat.src    = SRC_P;
    p_beat.need   = p_need;

    np_beat       = '0;
    np_beat.sop   = 1'b1;
    np_beat.eop   = 1'b1;
    np_beat.src   = SRC_NP;
    np_beat.need  = np_need;

    cpl_beat      = '0;
    cpl_beat.sop  = cpl_sop;
    cpl_beat.eop  = cpl_eop;
    cpl_beat.src  = SRC_CPL;
    cpl_beat.need = cpl_need;
  end

  assign consume               = {cpl_take, np_take, p_take};
  assign consume_data[SRC_P]   = p_need;
  assign consume_data[SRC_NP]  = np_need;
  assign consume_data[SRC_CPL] = cpl_need;

  odr_tx_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .contained    (contained),
      .link_up      (link_up),
      .p_valid      (p_valid),
      .p_ready      (p_ready),
      .p_beat       (p_beat),
      .p_ok         (p_ok),
      .p_take       (p_take),
      .p_waiting    (),
      .np_valid     (np_valid),
      .np_take      (np_take),
      .np_beat      (np_beat),
      .cpl_req      (cpl_req),
      .cpl_take     (cpl_take),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_beat     (cpl_beat),
      .consume      (consume),
      .consume_data (consume_data),
      .refund_hdr   (refund_hdr),
      .refund_data  (refund_data),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx_data      (),
      .tx_sop       (tx_sop),
      .tx_eop       (tx_eop),
      .tx_eop_dw    (),
      .tx_nullify   (tx_nullify),
      .done         (),
      .evt          (),
      .np_sent_valid(),
      .np_sent_tag  (),
      .idle         ()
  );

  // Hold the first cycle in reset
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Assume the posted and completion sources keep a beat until ready
  // Containment flushes both sources, so a beat refused in a contained cycle may go.
  always_ff @(posedge clk) begin
    p_stall_q     <= rst_n && p_valid && !p_ready && !contained;
    cpl_stall_q   <= rst_n && cpl_valid && !cpl_ready && !contained;
    p_payload_q   <= {p_sop, p_eop, p_need};
    cpl_payload_q <= {cpl_sop, cpl_eop, cpl_need};
  end

  always_comb begin
    if (rst_n && p_stall_q) begin
      assume (p_valid && ({p_sop, p_eop, p_need} == p_payload_q));
    end
    if (rst_n && cpl_stall_q) begin
      assume (cpl_valid && ({cpl_sop, cpl_eop, cpl_need} == cpl_payload_q));
    end
  end

  // Assume the sources send whole TLPs
  // Only a first beat inside a TLP is ruled out, and containment ends the TLP at both sources.
  always_ff @(posedge clk) begin
    if (!rst_n || contained) begin
      p_inside_q   <= 1'b0;
      cpl_inside_q <= 1'b0;
    end else begin
      if (p_valid && p_ready) begin
        p_inside_q <= !p_eop;
      end
      if (cpl_valid && cpl_ready) begin
        cpl_inside_q <= !cpl_eop;
      end
    end
  end

  always_comb begin
    if (rst_n && p_valid && p_inside_q) begin
      assume (!p_sop);
    end
    if (rst_n && cpl_valid && cpl_inside_q) begin
      assume (!cpl_sop);
    end
  end

  logic                                   grant;
  tx_src_e                                grant_src;
  logic                                   start;
  logic                                   finish;
  logic                                   waiting_start;

  logic    [          1:0]                granted_q;
  tx_src_e [   GRANTS-1:0]                granted_src_q;
  logic    [   GRANTS-1:0][FC_DATA_W-1:0] granted_need_q;
  logic    [   GRANTS-1:0]                granted_old_q;
  logic                                   on_stream_q;
  tx_src_e                                stream_src_q;
  logic    [FC_DATA_W-1:0]                stream_need_q;
  logic                                   stream_old_q;
  logic    [          1:0]                granted;
  tx_src_e [   GRANTS-1:0]                granted_src;
  logic    [   GRANTS-1:0][FC_DATA_W-1:0] granted_need;
  logic    [   GRANTS-1:0]                granted_old;
  logic                                   grant_lost;

  tx_src_e                                finish_src;
  logic    [FC_DATA_W-1:0]                finish_need;
  logic                                   finish_old;
  logic                                   front_drop;
  logic                                   second_drop;
  logic                                   null_refund;
  logic                                   null_old;

  // Watch the grants and the stream
  assign grant         = consume != '0;
  assign start         = tx_valid && tx_ready && tx_sop;
  assign finish        = tx_valid && tx_ready && tx_eop;
  assign waiting_start = tx_valid && tx_sop && !tx_ready;

  always_comb begin
    grant_src = SRC_P;
    for (int t = 0; t < SOURCES; t++) begin
      if (consume[t]) begin
        grant_src = tx_src_e'(t);
      end
    end
  end

  // Name the TLP that ends, which for a single beat is the one that starts
  assign finish_src  = start ? granted_src_q[0] : stream_src_q;
  assign finish_need = start ? granted_need_q[0] : stream_need_q;
  assign finish_old  = start ? granted_old_q[0] : stream_old_q;
  assign null_refund = finish && tx_nullify && !finish_old;
  assign null_old    = finish && tx_nullify && finish_old;

  // Drop the granted TLPs in containment, but for a first beat waiting on the stream
  assign front_drop  = contained && (granted_q != '0) && !tx_sop && !granted_old_q[0];
  assign second_drop = contained && (granted_q == 2'd2) && !granted_old_q[1];

  // Keep the granted TLPs that have not started, in grant order
  always_comb begin
    granted      = granted_q;
    granted_src  = granted_src_q;
    granted_need = granted_need_q;
    granted_old  = granted_old_q;
    grant_lost   = 1'b0;

    if (start && (granted != '0)) begin
      granted_src[0]  = granted_src[1];
      granted_need[0] = granted_need[1];
      granted_old[0]  = granted_old[1];
      granted         = granted - 1'b1;
    end

    if (contained) begin
      granted = (waiting_start && (granted != '0)) ? 2'd1 : 2'd0;
    end

    grant_lost = grant && (granted == 2'd2);
    if (grant && !grant_lost) begin
      granted_src[granted[0]]  = grant_src;
      granted_need[granted[0]] = consume_data[grant_src];
      granted_old[granted[0]]  = 1'b0;
      granted                  = granted + 1'b1;
    end

    // Mark every TLP of the period that link_up ends
    if (!link_up) begin
      granted_old = '1;
    end
  end

  // Follow the TLP on the stream
  always_ff @(posedge clk) begin
    granted_src_q  <= granted_src;
    granted_need_q <= granted_need;
    granted_old_q  <= granted_old;
    link_down_q    <= !link_up;
    if (start) begin
      stream_src_q  <= granted_src_q[0];
      stream_need_q <= granted_need_q[0];
      stream_old_q  <= granted_old_q[0];
    end
    if (!link_up) begin
      stream_old_q <= 1'b1;
    end
    if (!rst_n) begin
      granted_q   <= '0;
      on_stream_q <= 1'b0;
    end else begin
      granted_q <= granted;
      if (finish) begin
        on_stream_q <= 1'b0;
      end else if (start) begin
        on_stream_q <= 1'b1;
      end
    end
  end

  logic [SOURCES-1:0]                start_live;
  logic [SOURCES-1:0]                null_live;
  logic [SOURCES-1:0]                front_cut;
  logic [SOURCES-1:0]                second_cut;
  logic [SOURCES-1:0]                front_held;
  logic [SOURCES-1:0]                second_held;
  logic [SOURCES-1:0][FC_DATA_W-1:0] consume_credit;
  logic [SOURCES-1:0][FC_DATA_W-1:0] start_credit;
  logic [SOURCES-1:0][FC_DATA_W-1:0] null_credit;
  logic [SOURCES-1:0][FC_DATA_W-1:0] front_credit;
  logic [SOURCES-1:0][FC_DATA_W-1:0] second_credit;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] slots_hdr;
  logic [SOURCES-1:0][FC_DATA_W-1:0] slots_data;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] consumed_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] consumed_data_q;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] live_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] live_data_q;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] held_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] held_data_q;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] terms_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] terms_data_q;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] owed_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] owed_data_q;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] given_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] given_data_q;
  logic [SOURCES-1:0][ FC_HDR_W-1:0] cut_hdr_q;
  logic [SOURCES-1:0][FC_DATA_W-1:0] cut_data_q;

  // Count the credits of each source in the link period
  // The conditional amounts are masks rather than selects, which lets the solver add and cancel
  // them as words instead of as bits.
  for (genvar t = 0; t < SOURCES; t++) begin : g_count
    assign start_live[t] = start && !granted_old_q[0] && (granted_src_q[0] == tx_src_e'(t));
    assign null_live[t] = null_refund && (finish_src == tx_src_e'(t));
    assign front_cut[t] = front_drop && (granted_src_q[0] == tx_src_e'(t));
    assign second_cut[t] = second_drop && (granted_src_q[1] == tx_src_e'(t));
    assign front_held[t]   = (granted_q != '0) && !granted_old_q[0] &&
        (granted_src_q[0] == tx_src_e'(t));
    assign second_held[t]  = (granted_q == 2'd2) && !granted_old_q[1] &&
        (granted_src_q[1] == tx_src_e'(t));

    assign consume_credit[t] = consume_data[t] & {FC_DATA_W{consume[t]}};
    assign start_credit[t] = granted_need_q[0] & {FC_DATA_W{start_live[t]}};
    assign null_credit[t] = finish_need & {FC_DATA_W{null_live[t]}};
    assign front_credit[t] = granted_need_q[0] & {FC_DATA_W{front_cut[t]}};
    assign second_credit[t] = granted_need_q[1] & {FC_DATA_W{second_cut[t]}};

    assign slots_hdr[t] = FC_HDR_W'(front_held[t]) + FC_HDR_W'(second_held[t]);
    assign slots_data[t] = (granted_need_q[0] & {FC_DATA_W{front_held[t]}}) +
        (granted_need_q[1] & {FC_DATA_W{second_held[t]}});

    always_ff @(posedge clk) begin
      if (!rst_n || !link_up) begin
        consumed_hdr_q[t]  <= '0;
        consumed_data_q[t] <= '0;
        live_hdr_q[t]      <= '0;
        live_data_q[t]     <= '0;
        held_hdr_q[t]      <= '0;
        held_data_q[t]     <= '0;
        terms_hdr_q[t]     <= '0;
        terms_data_q[t]    <= '0;
        owed_hdr_q[t]      <= '0;
        owed_data_q[t]     <= '0;
        given_hdr_q[t]     <= '0;
        given_data_q[t]    <= '0;
        cut_hdr_q[t]       <= '0;
        cut_data_q[t]      <= '0;
      end else begin
        consumed_hdr_q[t] <= consumed_hdr_q[t] + FC_HDR_W'(consume[t]);
        consumed_data_q[t] <= consumed_data_q[t] + consume_credit[t];
        live_hdr_q[t] <= live_hdr_q[t] + FC_HDR_W'(start_live[t]) - FC_HDR_W'(null_live[t]);
        live_data_q[t] <= live_data_q[t] + start_credit[t] - null_credit[t];
        held_hdr_q[t]      <= held_hdr_q[t] + FC_HDR_W'(consume[t]) -
            FC_HDR_W'(start_live[t]) - FC_HDR_W'(front_cut[t]) - FC_HDR_W'(second_cut[t]);
        held_data_q[t]     <= held_data_q[t] + consume_credit[t] - start_credit[t] -
            front_credit[t] - second_credit[t];
        terms_hdr_q[t]     <= FC_HDR_W'(null_live[t]) + FC_HDR_W'(front_cut[t]) +
            FC_HDR_W'(second_cut[t]);
        terms_data_q[t] <= null_credit[t] + front_credit[t] + second_credit[t];
        owed_hdr_q[t] <= terms_hdr_q[t];
        owed_data_q[t] <= terms_data_q[t];
        given_hdr_q[t] <= given_hdr_q[t] + refund_hdr[t];
        given_data_q[t] <= given_data_q[t] + refund_data[t];
        cut_hdr_q[t]       <= cut_hdr_q[t] + FC_HDR_W'(null_live[t]) + FC_HDR_W'(front_cut[t]) +
            FC_HDR_W'(second_cut[t]);
        cut_data_q[t] <= cut_data_q[t] + null_credit[t] + front_credit[t] + second_credit[t];
      end
    end

    // Check the balance and the refunds of the source
    always_comb begin
      if (rst_n && !init_q) begin
        a_tx_out_balance_hdr :
        assert (consumed_hdr_q[t] == live_hdr_q[t] + held_hdr_q[t] + terms_hdr_q[t] +
            owed_hdr_q[t] + given_hdr_q[t]);
        a_tx_out_balance_data :
        assert (consumed_data_q[t] == live_data_q[t] + held_data_q[t] + terms_data_q[t] +
            owed_data_q[t] + given_data_q[t]);
        a_tx_out_cut_hdr : assert (cut_hdr_q[t] == terms_hdr_q[t] + owed_hdr_q[t] + given_hdr_q[t]);
        a_tx_out_cut_data :
        assert (cut_data_q[t] == terms_data_q[t] + owed_data_q[t] + given_data_q[t]);
        a_tx_out_terms_hdr : assert (u_out.return_hdr[t] == terms_hdr_q[t]);
        a_tx_out_terms_data : assert (u_out.return_data[t] == terms_data_q[t]);
        a_tx_out_refund_hdr : assert (refund_hdr[t] == owed_hdr_q[t]);
        a_tx_out_refund_data : assert (refund_data[t] == owed_data_q[t]);
        a_tx_out_held_slots :
        assert ((held_hdr_q[t] == slots_hdr[t]) && (held_data_q[t] == slots_data[t]));
      end
    end
  end

  // Check the grants and the order of the stream
  always_comb begin
    if (!init_q && link_down_q) begin
      a_tx_out_link_refund : assert ((refund_hdr == '0) && (refund_data == '0));
    end
    if (rst_n && !init_q) begin
      a_tx_out_one_grant : assert ((consume & (consume - 1'b1)) == '0);
      a_tx_out_grant_room : assert (!grant_lost);
      a_tx_out_start_granted : assert (!start || (granted_q != '0));
      a_tx_out_start_framed : assert (!start || !on_stream_q);
      a_tx_out_finish_started : assert (!finish || start || on_stream_q);
      a_tx_out_keep_granted : assert (!(contained && waiting_start) || (granted_q != '0));
    end
  end

  logic       kept_q;
  logic [1:0] drop_due_q;
  logic [1:0] null_due_q;
  logic [1:0] kept_due_q;

  // Record the causes of the refunds now due
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_q     <= 1'b0;
      drop_due_q <= '0;
      null_due_q <= '0;
      kept_due_q <= '0;
    end else begin
      if (start) begin
        kept_q <= 1'b0;
      end
      if (contained && waiting_start) begin
        kept_q <= 1'b1;
      end
      drop_due_q <= {drop_due_q[0], link_up && (front_drop || second_drop)};
      null_due_q <= {null_due_q[0], link_up && null_refund && !kept_q};
      kept_due_q <= {kept_due_q[0], link_up && null_refund && kept_q};
    end
  end

  // Show a refund for each kind of cut TLP, and a nullified TLP of a past period
  always_comb begin
    if (rst_n && !init_q) begin
      c_tx_out_drop_refund :
      cover (link_up && drop_due_q[1] && (refund_hdr != '0) && (refund_data != '0));
      c_tx_out_null_refund :
      cover (link_up && null_due_q[1] && (refund_hdr != '0) && (refund_data != '0));
      c_tx_out_kept_refund :
      cover (link_up && kept_due_q[1] && (refund_hdr != '0) && (refund_data != '0));
      c_tx_out_null_old : cover (null_old && link_up);
    end
  end

  // Tie the model to the unit's registers, so that the proof is inductive
  // The unit counts a grant into its held credits a cycle late, so the grant of the cycle
  // before is added to them.
  if (INVARIANTS) begin : g_inv
    logic out_first;
    logic skid_first;

    assign out_first  = u_out.out_valid && u_out.out.sop;
    assign skid_first = u_out.skid_valid && u_out.skid.sop;

    for (genvar t = 0; t < SOURCES; t++) begin : g_src
      logic [FC_DATA_W-1:0] late_credit;

      assign late_credit = u_out.consume_data_q[t] & {FC_DATA_W{u_out.consume_q[t]}};

      always_comb begin
        if (rst_n && !init_q) begin
          a_tx_out_held_hdr :
          assert (u_out.held_hdr[t] + FC_HDR_W'(u_out.consume_q[t]) == held_hdr_q[t]);
          a_tx_out_held_data : assert (u_out.held_data[t] + late_credit == held_data_q[t]);
        end
      end
    end

    always_comb begin
      if (rst_n && !init_q) begin
        a_tx_out_granted : assert (granted_q == (2'(out_first) + 2'(skid_first)));
        if (out_first) begin
          a_tx_out_out_slot :
          assert ((granted_src_q[0] == u_out.out.src) && (granted_need_q[0] == u_out.out.need) &&
              (granted_old_q[0] == u_out.out_old));
        end
        if (skid_first) begin
          a_tx_out_skid_slot :
          assert ((granted_src_q[out_first] == u_out.skid.src) &&
              (granted_need_q[out_first] == u_out.skid.need) &&
              (granted_old_q[out_first] == u_out.skid_old));
        end
        a_tx_out_stream : assert (on_stream_q == u_out.on_tlp);
        if (on_stream_q) begin
          a_tx_out_stream_tlp :
          assert ((stream_src_q == u_out.tlp_src) && (stream_need_q == u_out.tlp_need) &&
              (stream_old_q == u_out.tlp_old));
        end
        a_tx_out_p_inside : assert (p_inside_q == (u_out.lock && (u_out.lock_src == SRC_P)));
        a_tx_out_cpl_inside : assert (cpl_inside_q == (u_out.lock && (u_out.lock_src == SRC_CPL)));
        a_tx_out_lock_src :
        assert ((u_out.lock_src == SRC_P) || (u_out.lock_src == SRC_CPL) ||
            ((u_out.lock_src == SRC_NP) && !u_out.lock));
        a_tx_out_lock :
        assert (u_out.lock == (u_out.skid_valid ? !u_out.skid.eop :
            (u_out.out_valid ? !u_out.out.eop : u_out.on_tlp)));
        a_tx_out_skid_behind : assert (!u_out.skid_valid || u_out.out_valid);
        a_tx_out_out_first : assert (!u_out.out_valid || (u_out.out.sop == !u_out.on_tlp));
        a_tx_out_skid_first : assert (!u_out.skid_valid || (u_out.skid.sop == u_out.out.eop));
      end
    end
  end

endmodule
