// Posted TLP planner

module odr_tx_plan
  import odr_pkg::*;
  import odr_tx_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       flush,
    input  logic     [SIZE_CODE_W-1:0] mps,
    input  logic                       busy,
    input  logic                       coming,
    input  logic                       stream_valid,
    input  logic                       line_valid,
    output logic                       line_ready,
    input  tx_line_t                   line,
    output logic                       rec_valid,
    input  logic                       rec_ready,
    output tx_prec_t                   rec,
    output logic                       idle
);

  // Chaining stops after this many held cycles with the stream idle. A line reaches the planner
  // 5 cycles after its commit and a record reaches tx_valid 4 cycles after it leaves, so the
  // first line of a TLP still starts within 16 idle cycles of its commit.
  localparam int HOLD_LIMIT = 8;
  localparam int HOLD_W = $clog2(HOLD_LIMIT + 1);

  logic     [      LEN_W-1:0] mps_dws;

  logic                       cur_valid;
  // The line start and chain fields are read from the incoming line only
  // verilator lint_off UNUSEDSIGNAL
  tx_line_t                   cur;
  // verilator lint_on UNUSEDSIGNAL
  logic     [      POS_W-1:0] pos;
  logic                       open_tlp;
  logic     [      LEN_W-1:0] acc;
  logic     [      LEN_W-1:0] room;
  logic     [RUN_LINES_W-1:0] lines_acc;
  logic     [RUN_LINES_W-1:0] lines_open;
  logic     [  DW_ADDR_W-1:0] tlp_addr;
  logic     [      POS_W-1:0] tlp_start;
  logic     [            3:0] tlp_first_be;
  logic                       tlp_db;

  logic     [      POS_W-1:0] piece_start;
  logic     [      POS_W-1:0] run_end;
  logic                       run_open;
  logic     [        POS_W:0] run_next;
  logic     [        POS_W:0] run_len;
  logic     [      LEN_W-1:0] budget;
  logic                       clamp;
  logic     [      POS_W-1:0] piece_end;
  logic     [        POS_W:0] piece_len;
  logic     [      LEN_W-1:0] room_left;
  logic                       line_done;
  logic                       chain;
  logic                       extend;
  logic                       wait_next;
  logic                       fire;
  logic                       emit;
  logic                       held;
  logic     [     HOLD_W-1:0] hold_count;
  logic                       hold_spent;
  logic     [      LEN_W-1:0] total;

  // Max payload in DWs
  always_comb begin
    if (mps > 3'(MPS_CODE_MAX)) begin
      mps_dws = LEN_W'(32) << MPS_CODE_MAX;
    end else begin
      mps_dws = LEN_W'(32) << mps;
    end
  end

  // Select the run at the current position
  always_comb begin
    if (open_tlp) begin
      piece_start = '0;
      run_end     = cur.cont_end;
      run_open    = cur.cont_open;
      run_next    = cur.cont_next;
    end else begin
      piece_start = pos;
      run_end     = cur.run_end[pos];
      run_open    = cur.run_open[pos];
      run_next    = cur.run_next[pos];
    end
    run_len = {1'b0, run_end} - {1'b0, piece_start} + 1'b1;
  end

  // Cut a continued run at Max Payload Size
  assign budget = open_tlp ? room : mps_dws;
  assign clamp  = open_tlp && (room < LEN_W'(run_len));

  always_comb begin
    if (clamp) begin
      piece_end = POS_W'(room - 1'b1);
      piece_len = (POS_W + 1)'(room);
    end else begin
      piece_end = run_end;
      piece_len = run_len;
    end
  end

  assign room_left = budget - LEN_W'(piece_len);
  assign line_done = !clamp && run_next[POS_W];

  // Carry the run into the next line when it follows without a 4 KB crossing
  assign chain = line_valid && (line.addr == cur.addr_next) && (line.addr[5:0] != '0) &&
      line.cont_ok;
  assign extend = run_open && !clamp && chain && (room_left != '0) && !hold_spent;

  // Hold an open run at the line end while another committed line is on its way, or while older
  // TLPs are still queued so that waiting costs no latency
  assign wait_next = run_open && !clamp && !line_valid && (coming || busy) && (room_left != '0) &&
      !hold_spent;

  // Record of a finished TLP
  assign total = (open_tlp ? acc : '0) + LEN_W'(piece_len);
  assign lines_open = open_tlp ? lines_acc : '0;

  always_comb begin
    rec.addr      = open_tlp ? tlp_addr : {cur.addr, piece_start};
    rec.first_be  = open_tlp ? tlp_first_be : cur.be[4*piece_start+:4];
    rec.last_be   = (total == LEN_W'(1)) ? 4'b0000 : cur.be[4*piece_end+:4];
    rec.len       = total;
    rec.start     = open_tlp ? tlp_start : piece_start;
    rec.line_last = line_done;
    rec.lines     = lines_open + RUN_LINES_W'(line_done);
    rec.db        = (open_tlp && tlp_db) || cur.db;
  end

  assign rec_valid  = cur_valid && !extend && !wait_next;
  assign fire       = cur_valid && !wait_next && (extend || rec_ready);
  assign line_ready = !cur_valid || (fire && (extend || line_done));

  assign idle       = !cur_valid;

  // Count the cycles that the planned TLP is held back
  assign emit       = rec_valid && rec_ready;
  assign held       = cur_valid && (open_tlp || extend || wait_next) && !stream_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || emit) begin
      hold_count <= '0;
      hold_spent <= 1'b0;
    end else if (held && !hold_spent) begin
      hold_count <= hold_count + 1'b1;
      hold_spent <= (hold_count == HOLD_W'(HOLD_LIMIT - 1));
    end
  end

  // Walk the runs of the current line
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid <= 1'b0;
      pos       <= '0;
      open_tlp  <= 1'b0;
      acc       <= '0;
      room      <= '0;
      lines_acc <= '0;
    end else begin
      if (line_ready) begin
        cur_valid <= line_valid;
        pos       <= line.first_start;
      end else if (fire) begin
        pos <= clamp ? piece_end + 1'b1 : run_next[POS_W-1:0];
      end
      if (fire) begin
        open_tlp  <= extend;
        acc       <= total;
        room      <= room_left;
        lines_acc <= extend ? lines_open + 1'b1 : '0;
      end
    end
  end

  // Remember where a continued TLP began
  always_ff @(posedge clk) begin
    if (fire && extend && !open_tlp) begin
      tlp_addr     <= {cur.addr, piece_start};
      tlp_start    <= piece_start;
      tlp_first_be <= cur.be[4*piece_start+:4];
      tlp_db       <= cur.db;
    end else if (fire && extend) begin
      tlp_db <= tlp_db || cur.db;
    end
  end

  always_ff @(posedge clk) begin
    if (line_ready && line_valid) begin
      cur <= line;
    end
  end

endmodule
