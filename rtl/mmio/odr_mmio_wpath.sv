// MMIO write data path

module odr_mmio_wpath
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Decoded command
    input  logic                 cmd_valid,
    output logic                 cmd_ready,
    input  logic    [PORT_W-1:0] cmd_port,
    input  wr_cmd_t              cmd,

    // Host write data
    input  logic [DATA_W-1:0] w_data,
    input  logic [STRB_W-1:0] w_strb,
    input  logic              w_valid,
    output logic              w_ready,

    // Ports that take no new requests
    input logic [NUM_PORTS-1:0] contained,

    // Beats to the port buffers
    output logic     [NUM_PORTS-1:0] out_valid,
    input  logic     [NUM_PORTS-1:0] out_ready,
    output wr_beat_t [NUM_PORTS-1:0] out_beat,

    // Last beat in a port buffer, or consumed for a dropped write
    output logic [NUM_PORTS-1:0]               fwd_done_valid,
    output logic [NUM_PORTS-1:0]               fwd_done_fail,
    output logic [NUM_PORTS-1:0][AXI_ID_W-1:0] fwd_done_id,
    output logic [NUM_PORTS-1:0][B_SLOT_W-1:0] fwd_done_slot,
    output logic                               drop_done_valid,
    output logic [ AXI_ID_W-1:0]               drop_done_id,
    output logic [ B_SLOT_W-1:0]               drop_done_slot,

    // Configuration write to the request queues, or its drop for bad strobes or containment
    output logic                   cw_valid,
    input  logic                   cw_ready,
    output logic    [  PORT_W-1:0] cw_port,
    output np_req_t                cw_req,
    output logic                   cfg_drop_valid,
    output logic    [AXI_ID_W-1:0] cfg_drop_id,
    output logic    [B_SLOT_W-1:0] cfg_drop_slot
);

  localparam int LANE_W = BEAT_OFF_W;

  typedef struct packed {
    wr_beat_t            beat;
    logic [AXI_ID_W-1:0] id;
    logic [B_SLOT_W-1:0] slot;
  } entry_t;

  // Burst position
  logic                                        w_fire;
  logic                                        w_forward;
  logic                                        w_cfg;
  logic                                        cfg_busy;
  logic                                        beat_first;
  logic                                        beat_last;
  logic    [   AXI_LEN_W-1:0]                  beat_count;
  logic    [  PAGE_OFF_W-1:0]                  beat_offset;
  logic    [  PAGE_OFF_W-1:0]                  next_offset;
  logic    [  PAGE_OFF_W-1:0]                  size_mask;

  // Stage 1, lanes and doorbell compares
  logic                                        s1_valid;
  logic                                        s1_cfg;
  logic    [            15:0]                  s1_bdf;
  logic    [      PORT_W-1:0]                  s1_port;
  logic    [      PAGE_W-1:0]                  s1_page;
  logic    [  PAGE_OFF_W-1:0]                  s1_offset;
  logic    [      LANE_W-1:0]                  s1_size_mask;
  logic    [      DATA_W-1:0]                  s1_data;
  logic    [      STRB_W-1:0]                  s1_strb;
  logic                                        s1_first;
  logic                                        s1_last;
  logic                                        s1_single;
  logic                                        s1_combine;
  logic                                        s1_barrier;
  logic    [    AXI_ID_W-1:0]                  s1_id;
  logic    [    B_SLOT_W-1:0]                  s1_slot;
  logic                                        s1_db_hit;
  logic    [   DB_PAGE_W-1:0]                  s1_db_page;
  logic    [  DB_LIMIT_W-1:0]                  s1_db_limit;
  logic    [DB_SHIFT_MAX-1:0]                  s1_db_align;
  logic    [  DB_SHIFT_W-1:0]                  s1_db_shift;
  logic    [      STRB_W-1:0]                  lane_ok;
  logic    [ DW_PER_BEAT-1:0]                  dw_hit;
  logic    [ DW_PER_BEAT-1:0][   DB_IDX_W-1:0] dw_index;

  // Stage 2, doorbell classification
  logic                                        s2_valid;
  logic                                        s2_cfg;
  logic    [            15:0]                  s2_bdf;
  logic    [    DW_IDX_W-1:0]                  s2_dw;
  logic    [      PORT_W-1:0]                  s2_port;
  logic    [ BEAT_ADDR_W-1:0]                  s2_addr;
  logic    [      DATA_W-1:0]                  s2_data;
  logic    [      STRB_W-1:0]                  s2_strb;
  logic                                        s2_first;
  logic                                        s2_last;
  logic                                        s2_single;
  logic                                        s2_combine;
  logic                                        s2_barrier;
  logic    [    AXI_ID_W-1:0]                  s2_id;
  logic    [    B_SLOT_W-1:0]                  s2_slot;
  logic    [ DW_PER_BEAT-1:0]                  s2_dw_hit;
  logic    [ DW_PER_BEAT-1:0][   DB_IDX_W-1:0] s2_dw_index;
  logic    [ DW_PER_BEAT-1:0]                  dw_any;
  logic    [ DW_PER_BEAT-1:0]                  dw_full;
  entry_t                                      entry_in;

  // Configuration write DW
  logic                                        cfg_one_dw;
  logic    [    DW_IDX_W-1:0]                  cfg_dw;
  np_req_t                                     cfg_req;

  // Port queues
  logic    [   NUM_PORTS-1:0]                  queue_room;
  logic    [   NUM_PORTS-1:0][OUT_COUNT_W-1:0] queue_count;
  entry_t  [   NUM_PORTS-1:0]                  queue_head;
  logic    [   NUM_PORTS-1:0]                  queue_pop;

  // Reserve queue space for every beat of a port still in the pipe
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [OUT_COUNT_W-1:0] pending;

      pending = queue_count[p] + OUT_COUNT_W'(s1_valid && !s1_cfg && (s1_port == PORT_W'(p))) +
          OUT_COUNT_W'(s2_valid && !s2_cfg && (s2_port == PORT_W'(p)));
      queue_room[p] = pending < OUT_COUNT_W'(OUT_DEPTH);
    end
  end

  // Accept W while the target port has room
  // A configuration write waits until the one before it has left for its request queue.
  assign cfg_busy = cw_valid || (s1_valid && s1_cfg) || (s2_valid && s2_cfg);
  assign w_ready = cmd_valid && (cmd.forward ? queue_room[cmd_port] : !(cmd.cfg && cfg_busy));
  assign w_fire = w_valid && w_ready;
  assign w_forward = w_fire && cmd.forward;
  assign w_cfg = w_fire && cmd.cfg;
  assign beat_last = (beat_count == cmd.len);
  assign cmd_ready = w_fire && beat_last;

  // Advance the beat address, aligned to the size after the first beat
  assign size_mask = (PAGE_OFF_W'(1) << cmd.size) - 1'b1;
  assign beat_offset = beat_first ? cmd.offset : next_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_first  <= 1'b1;
      beat_count  <= '0;
      next_offset <= '0;
    end else if (w_fire) begin
      beat_first  <= beat_last;
      beat_count  <= beat_last ? '0 : beat_count + 1'b1;
      next_offset <= (beat_offset & ~size_mask) + size_mask + 1'b1;
    end
  end

  // Report the last beat of a dropped write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_done_valid <= 1'b0;
    end else begin
      drop_done_valid <= w_fire && !cmd.forward && !cmd.cfg && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      drop_done_id   <= cmd.id;
      drop_done_slot <= cmd.slot;
    end
  end

  // Load stage 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= w_forward || w_cfg;
    end
  end

  always_ff @(posedge clk) begin
    if (w_forward || w_cfg) begin
      s1_cfg       <= cmd.cfg;
      s1_bdf       <= cmd.bdf;
      s1_port      <= cmd_port;
      s1_page      <= cmd.page;
      s1_offset    <= beat_offset;
      s1_size_mask <= size_mask[LANE_W-1:0];
      s1_data      <= w_data;
      s1_strb      <= w_strb;
      s1_first     <= beat_first;
      s1_last      <= beat_last;
      s1_single    <= (cmd.len == '0);
      s1_combine   <= cmd.combine;
      s1_barrier   <= cmd.barrier;
      s1_id        <= cmd.id;
      s1_slot      <= cmd.slot;
      s1_db_hit    <= cmd.db_hit;
      s1_db_page   <= cmd.db_page;
      s1_db_limit  <= cmd.db_limit;
      s1_db_align  <= cmd.db_align;
      s1_db_shift  <= cmd.db_shift;
    end
  end

  // Limit strobes to the lanes of the beat address and size
  always_comb begin
    for (int l = 0; l < STRB_W; l++) begin
      lane_ok[l] = (LANE_W'(l) >= s1_offset[LANE_W-1:0]) &&
          (LANE_W'(l) <= (s1_offset[LANE_W-1:0] | s1_size_mask));
    end
  end

  // Compare each DW against the doorbell grid
  always_comb begin
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      logic [DB_OFFSET_W-1:0] dw_offset;

      dw_offset = {s1_db_page, s1_offset[PAGE_OFF_W-1:LANE_W], DW_IDX_W'(k)};
      dw_hit[k] = s1_db_hit && ((dw_offset[DB_SHIFT_MAX-1:0] & s1_db_align) == '0) &&
          (DB_LIMIT_W'(dw_offset) < s1_db_limit);
      dw_index[k] = DB_IDX_W'(dw_offset >> s1_db_shift);
    end
  end

  // Load stage 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_cfg      <= s1_cfg;
      s2_bdf      <= s1_bdf;
      s2_dw       <= s1_offset[LANE_W-1:2];
      s2_port     <= s1_port;
      s2_addr     <= {s1_page, s1_offset[PAGE_OFF_W-1:LANE_W]};
      s2_data     <= s1_data;
      s2_strb     <= s1_strb & lane_ok;
      s2_first    <= s1_first;
      s2_last     <= s1_last;
      s2_single   <= s1_single;
      s2_combine  <= s1_combine;
      s2_barrier  <= s1_barrier;
      s2_id       <= s1_id;
      s2_slot     <= s1_slot;
      s2_dw_hit   <= dw_hit;
      s2_dw_index <= dw_index;
    end
  end

  // Classify the beat against the doorbells it touches
  always_comb begin
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      dw_any[k]  = |s2_strb[4*k+:4];
      dw_full[k] = (s2_strb == (STRB_W'(4'hf) << (4 * k)));
    end
  end

  always_comb begin
    entry_in               = '0;
    entry_in.beat.addr     = s2_addr;
    entry_in.beat.data     = s2_data;
    entry_in.beat.strb     = s2_strb;
    entry_in.beat.first    = s2_first;
    entry_in.beat.last     = s2_last;
    entry_in.beat.combine  = s2_combine;
    entry_in.beat.barrier  = s2_barrier;
    entry_in.beat.db_touch = |(dw_any & s2_dw_hit);
    entry_in.beat.db_full  = s2_single && |(dw_full & s2_dw_hit);
    entry_in.id            = s2_id;
    entry_in.slot          = s2_slot;
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      entry_in.beat.db_index |= (dw_full[k] && s2_dw_hit[k]) ? s2_dw_index[k] : '0;
    end
  end

  // Queue beats per port, so a full buffer holds only its own port
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    odr_fifo #(
        .WIDTH($bits(entry_t)),
        .DEPTH(OUT_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .in_valid (s2_valid && !s2_cfg && (s2_port == PORT_W'(p))),
        // Space is reserved at the W handshake, so in_ready is never low on a push.
        // verilator lint_off PINCONNECTEMPTY
        .in_ready (),
        // verilator lint_on PINCONNECTEMPTY
        .in_data  (entry_in),
        .out_valid(out_valid[p]),
        .out_ready(out_ready[p]),
        .out_data (queue_head[p]),
        .count    (queue_count[p])
    );

    assign out_beat[p]  = queue_head[p].beat;
    assign queue_pop[p] = out_valid[p] && out_ready[p];

    // Report the last beat taken by the port buffer
    // A contained port takes queued beats and discards them, so the write is answered with the
    // error response.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fwd_done_valid[p] <= 1'b0;
      end else begin
        fwd_done_valid[p] <= queue_pop[p] && queue_head[p].beat.last;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_pop[p]) begin
        fwd_done_fail[p] <= contained[p];
      end
    end

    always_ff @(posedge clk) begin
      if (queue_pop[p]) begin
        fwd_done_id[p]   <= queue_head[p].id;
        fwd_done_slot[p] <= queue_head[p].slot;
      end
    end
  end

  // Find the one DW that a configuration write enables
  // A beat with no strobes is still sent, with First BE 0000, to the DW of its address.
  always_comb begin
    cfg_dw = s2_dw;
    for (int k = 0; k < DW_PER_BEAT; k++) begin
      if (dw_any[k]) begin
        cfg_dw = DW_IDX_W'(k);
      end
    end
  end

  assign cfg_one_dw = (dw_any & (dw_any - 1'b1)) == '0;

  always_comb begin
    cfg_req          = '0;
    cfg_req.kind     = NP_CFGWR;
    cfg_req.addr     = (ADDR_W - 2)'({s2_addr[PAGE_OFF_W-LANE_W-1:0], cfg_dw});
    cfg_req.bdf      = s2_bdf;
    cfg_req.len      = NP_LEN_W'(1);
    cfg_req.first_be = s2_strb[4*cfg_dw+:4];
    cfg_req.wdata    = s2_data[32*cfg_dw+:32];
    cfg_req.id       = s2_id;
    cfg_req.b_slot   = s2_slot;
  end

  // Hold the configuration write until its port queue takes it
  // A write whose data arrives while its port is contained is answered here with the error
  // response. Sent on, it could reach the tracker in the cycles before a release takes effect,
  // and the release would flush it unanswered.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cw_valid       <= 1'b0;
      cfg_drop_valid <= 1'b0;
    end else begin
      if (s2_valid && s2_cfg && cfg_one_dw && !contained[s2_port]) begin
        cw_valid <= 1'b1;
      end else if (cw_ready) begin
        cw_valid <= 1'b0;
      end
      cfg_drop_valid <= s2_valid && s2_cfg && (!cfg_one_dw || contained[s2_port]);
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_cfg) begin
      cw_port       <= s2_port;
      cw_req        <= cfg_req;
      cfg_drop_id   <= s2_id;
      cfg_drop_slot <= s2_slot;
    end
  end

endmodule
