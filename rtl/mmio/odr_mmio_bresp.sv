// MMIO write response queues

module odr_mmio_bresp
  import odr_pkg::*;
  import odr_mmio_pkg::*;
#(
    parameter int NUM_PORTS = 2,
    localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Slot allocation at the AW handshake
    input  logic                              alloc_valid,
    input  logic [AXI_ID_W-1:0]               alloc_id,
    output logic [ AXI_IDS-1:0]               alloc_full,
    output logic [ AXI_IDS-1:0][B_SLOT_W-1:0] alloc_slot,

    // Decoded response
    input logic                resp_valid,
    input logic [AXI_ID_W-1:0] resp_id,
    input logic [B_SLOT_W-1:0] resp_slot,
    input logic [         1:0] resp_code,
    input logic                resp_barrier,
    input logic [  PORT_W-1:0] resp_port,

    // Write completion, one forwarded write per port and one dropped write per cycle
    input logic [NUM_PORTS-1:0]               fwd_done_valid,
    input logic [NUM_PORTS-1:0]               fwd_done_fail,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] fwd_done_id,
    input logic [NUM_PORTS-1:0][B_SLOT_W-1:0] fwd_done_slot,
    input logic                               drop_done_valid,
    input logic [ AXI_ID_W-1:0]               drop_done_id,
    input logic [ B_SLOT_W-1:0]               drop_done_slot,
    input logic                               cfg_drop_valid,
    input logic [ AXI_ID_W-1:0]               cfg_drop_id,
    input logic [ B_SLOT_W-1:0]               cfg_drop_slot,
    input logic [NUM_PORTS-1:0]               barrier_done,
    input logic [NUM_PORTS-1:0]               barrier_fail,

    // Configuration write completions from the ports
    input logic [NUM_PORTS-1:0]               cfg_done_valid,
    input logic [NUM_PORTS-1:0][AXI_ID_W-1:0] cfg_done_id,
    input logic [NUM_PORTS-1:0][B_SLOT_W-1:0] cfg_done_slot,
    input logic [NUM_PORTS-1:0][         1:0] cfg_done_resp,

    // Response of a failed write in the current error mode
    input logic [1:0] err_resp,

    // Host write response
    output logic                b_valid,
    input  logic                b_ready,
    output logic [AXI_ID_W-1:0] b_id,
    output logic [         1:0] b_resp,

    // Writes of each port from their decode to their B handshake
    output logic [NUM_PORTS-1:0] port_busy
);

  // Queue pointers per ID
  logic [    AXI_IDS-1:0][   B_SLOT_W-1:0] wr_ptr;
  logic [    AXI_IDS-1:0][   B_SLOT_W-1:0] rd_ptr;
  logic [    AXI_IDS-1:0][  B_COUNT_W-1:0] queued;
  logic [    AXI_IDS-1:0][  B_COUNT_W-1:0] held;
  logic [    AXI_IDS-1:0][  B_COUNT_W-1:0] held_next;
  logic [    AXI_IDS-1:0]                  held_full;

  // Queue entries
  logic [            1:0]                  entry_code      [AXI_IDS][B_DEPTH];
  logic                                    entry_data_done [AXI_IDS][B_DEPTH];
  logic                                    entry_fence_wait[AXI_IDS][B_DEPTH];
  logic [     PORT_W-1:0]                  entry_port      [AXI_IDS][B_DEPTH];
  logic [FENCE_SEQ_W-1:0]                  entry_seq       [AXI_IDS][B_DEPTH];
  logic                                    entry_counted   [AXI_IDS][B_DEPTH];

  // Barrier order per port
  logic [  NUM_PORTS-1:0]                  fence_pulse;
  logic [  NUM_PORTS-1:0]                  fence_fail;
  logic [  NUM_PORTS-1:0][FENCE_SEQ_W-1:0] fence_issue;
  logic [  NUM_PORTS-1:0][FENCE_SEQ_W-1:0] fence_done;

  // Response output
  logic [    AXI_IDS-1:0]                  head_ready;
  logic [    AXI_IDS-1:0][            1:0] head_code;
  logic [            1:0]                  grant_code;
  logic [    AXI_IDS-1:0]                  grant;
  logic [   AXI_ID_W-1:0]                  grant_id;
  logic                                    b_load;
  logic [    AXI_IDS-1:0]                  alloc_hit;
  logic [    AXI_IDS-1:0]                  pop_hit;
  logic [    AXI_IDS-1:0]                  retire_hit;
  logic [    AXI_IDS-1:0][    B_DEPTH-1:0] done_hit;
  logic [    AXI_IDS-1:0][    B_DEPTH-1:0] fail_hit;
  logic [    AXI_IDS-1:0][    B_DEPTH-1:0] cfg_hit;
  logic [            1:0]                  cfg_code        [AXI_IDS][B_DEPTH];

  // Writes held per port
  logic                                    resp_counted;
  logic [    AXI_IDS-1:0][     PORT_W-1:0] head_port;
  logic [    AXI_IDS-1:0]                  head_counted;
  logic [     PORT_W-1:0]                  grant_port;
  logic                                    grant_counted;
  logic [     PORT_W-1:0]                  b_port;
  logic                                    b_counted;

  // Decode handshakes per ID
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      alloc_hit[i]  = alloc_valid && (alloc_id == AXI_ID_W'(i));
      retire_hit[i] = b_valid && b_ready && (b_id == AXI_ID_W'(i));
      held_next[i]  = held[i] + B_COUNT_W'(alloc_hit[i]) - B_COUNT_W'(retire_hit[i]);
    end
  end

  // Flag every ID that will hold four writes in the next cycle
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      held_full[i] = held_next[i] == B_COUNT_W'(B_DEPTH);
    end
  end

  assign alloc_full = held_full;

  assign alloc_slot = wr_ptr;

  // Decode completed entries
  always_comb begin
    done_hit = '0;
    fail_hit = '0;
    cfg_hit  = '0;
    for (int i = 0; i < AXI_IDS; i++) begin
      for (int s = 0; s < B_DEPTH; s++) begin
        cfg_code[i][s] = AXI_OKAY;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (fwd_done_valid[p]) begin
        done_hit[fwd_done_id[p]][fwd_done_slot[p]] = 1'b1;
        fail_hit[fwd_done_id[p]][fwd_done_slot[p]] = fwd_done_fail[p];
      end
      if (cfg_done_valid[p]) begin
        done_hit[cfg_done_id[p]][cfg_done_slot[p]] = 1'b1;
        cfg_hit[cfg_done_id[p]][cfg_done_slot[p]]  = 1'b1;
        cfg_code[cfg_done_id[p]][cfg_done_slot[p]] = cfg_done_resp[p];
      end
    end
    if (drop_done_valid) begin
      done_hit[drop_done_id][drop_done_slot] = 1'b1;
    end
    if (cfg_drop_valid) begin
      done_hit[cfg_drop_id][cfg_drop_slot] = 1'b1;
    end
  end

  // Oldest entry of every ID
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      head_ready[i] = (queued[i] != '0) && entry_data_done[i][rd_ptr[i]] &&
          !entry_fence_wait[i][rd_ptr[i]];
      head_code[i] = entry_code[i][rd_ptr[i]];
      head_port[i] = entry_port[i][rd_ptr[i]];
      head_counted[i] = entry_counted[i][rd_ptr[i]];
    end
  end

  assign pop_hit = b_load ? grant : '0;

  // Update pointers per ID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      queued <= '0;
      held   <= '0;
    end else begin
      for (int i = 0; i < AXI_IDS; i++) begin
        if (alloc_hit[i]) begin
          wr_ptr[i] <= wr_ptr[i] + 1'b1;
        end
        if (pop_hit[i]) begin
          rd_ptr[i] <= rd_ptr[i] + 1'b1;
        end
        queued[i] <= queued[i] + B_COUNT_W'(alloc_hit[i]) - B_COUNT_W'(pop_hit[i]);
        held[i]   <= held_next[i];
      end
    end
  end

  // Register barrier completions and count them per port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_pulse <= '0;
      fence_fail  <= '0;
      fence_issue <= '0;
      fence_done  <= '0;
    end else begin
      fence_pulse <= barrier_done;
      fence_fail  <= barrier_done & barrier_fail;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (resp_valid && resp_barrier && (resp_port == PORT_W'(p))) begin
          fence_issue[p] <= fence_issue[p] + 1'b1;
        end
        if (fence_pulse[p]) begin
          fence_done[p] <= fence_done[p] + 1'b1;
        end
      end
    end
  end

  // Track completion of every entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AXI_IDS; i++) begin
        for (int s = 0; s < B_DEPTH; s++) begin
          entry_data_done[i][s]  <= 1'b0;
          entry_fence_wait[i][s] <= 1'b0;
        end
      end
    end else begin
      for (int i = 0; i < AXI_IDS; i++) begin
        for (int s = 0; s < B_DEPTH; s++) begin
          logic [PORT_W-1:0] port;

          port = entry_port[i][s];

          if (alloc_hit[i] && (wr_ptr[i] == B_SLOT_W'(s))) begin
            entry_data_done[i][s]  <= 1'b0;
            entry_fence_wait[i][s] <= 1'b0;
          end else begin
            if (done_hit[i][s]) begin
              entry_data_done[i][s] <= 1'b1;
            end
            if (resp_valid && (resp_id == AXI_ID_W'(i)) && (resp_slot == B_SLOT_W'(s))) begin
              entry_fence_wait[i][s] <= resp_barrier;
            end else if (fence_pulse[port] && (entry_seq[i][s] == fence_done[port])) begin
              entry_fence_wait[i][s] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Record the response code and barrier position at decode
  // A later failure replaces the code: a last beat taken by a contained port, a failed barrier,
  // or the completion of a configuration write. Each of these comes after the decode.
  always_ff @(posedge clk) begin
    for (int i = 0; i < AXI_IDS; i++) begin
      for (int s = 0; s < B_DEPTH; s++) begin
        logic [PORT_W-1:0] port;

        port = entry_port[i][s];

        if (resp_valid && (resp_id == AXI_ID_W'(i)) && (resp_slot == B_SLOT_W'(s))) begin
          entry_code[i][s]    <= resp_code;
          entry_port[i][s]    <= resp_port;
          entry_seq[i][s]     <= fence_issue[resp_port];
          entry_counted[i][s] <= resp_counted;
        end else if (cfg_hit[i][s]) begin
          entry_code[i][s] <= cfg_code[i][s];
        end else if (fail_hit[i][s]) begin
          entry_code[i][s] <= err_resp;
        end else if (entry_fence_wait[i][s] && fence_fail[port] &&
                     (entry_seq[i][s] == fence_done[port])) begin
          entry_code[i][s] <= err_resp;
        end
      end
    end
  end

  // Pick an ID whose oldest write is complete
  odr_rr_arb #(
      .N(AXI_IDS)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (head_ready),
      .advance  (b_load),
      .grant    (grant),
      .grant_idx(grant_id)
  );

  assign b_load = (!b_valid || b_ready) && (head_ready != '0);

  always_comb begin
    grant_code    = '0;
    grant_port    = '0;
    grant_counted = 1'b0;
    for (int i = 0; i < AXI_IDS; i++) begin
      grant_code |= grant[i] ? head_code[i] : '0;
      grant_port |= grant[i] ? head_port[i] : '0;
      grant_counted |= grant[i] && head_counted[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (b_load) begin
      b_valid <= 1'b1;
    end else if (b_ready) begin
      b_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_id      <= grant_id;
      b_resp    <= grant_code;
      b_port    <= grant_port;
      b_counted <= grant_counted;
    end
  end

  // Count the writes of each port from decode to the B handshake
  // A write answered DECERR hit no window, so it belongs to no port.
  assign resp_counted = resp_code != AXI_DECERR;

  odr_mmio_count #(
      .NUM_PORTS(NUM_PORTS),
      .MAX_COUNT(AXI_IDS * B_DEPTH)
  ) u_port_count (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_valid(resp_valid && resp_counted),
      .decode_done (resp_valid && resp_counted),
      .decode_port (resp_port),
      .retire_valid(b_valid && b_ready && b_counted),
      .retire_port (b_port),
      .port_busy   (port_busy)
  );

endmodule
