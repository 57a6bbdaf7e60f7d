// Doorbell supersede decision

module odr_wcb_supersede
  import odr_pkg::*;
#(
    parameter  int WCB_LINES = 8,
    parameter  int SEQ_W     = $clog2(WCB_LINES) + 2,
    parameter  int TIME_W    = 17,
    localparam int IDX_W     = $clog2(WCB_LINES)
) (
    input logic clk,
    input logic rst_n,

    // Ring cleared by containment or release
    input logic             clear,
    input logic [SEQ_W-1:0] clear_seq,

    // Table entry read at the handshake
    input logic             accept,
    input logic             table_valid,
    input logic [SEQ_W-1:0] table_seq,

    // Beat in the check stage
    input logic                   check_valid,
    input logic [LINE_ADDR_W-1:0] check_line,
    input logic                   check_full,
    input logic [   DB_IDX_W-1:0] check_index,
    input logic                   check_same_line,

    // Beat in the update stage
    input logic                place,
    input logic                beat_valid,
    input logic                beat_merge,
    input logic                beat_db,
    input logic                beat_full,
    input logic [DB_IDX_W-1:0] beat_index,
    input logic [  TIME_W-1:0] beat_deadline,
    input logic [   SEQ_W-1:0] place_seq,

    // Ring pointers and the commit of every line
    input logic             seal,
    input logic [SEQ_W-1:0] tail,
    input logic [SEQ_W-1:0] tail_next,
    input logic [SEQ_W-1:0] commit,
    input logic [SEQ_W-1:0] commit_next,

    // Line state
    input logic [LINE_ADDR_W-1:0] line_addr    [WCB_LINES],
    input logic [     TIME_W-1:0] line_deadline[WCB_LINES],
    input logic [  WCB_LINES-1:0] line_reached,
    input logic [     TIME_W-1:0] open_deadline,

    // Decision
    output logic [ SEQ_W-1:0] beat_target,
    output logic              supersede,
    output logic [ IDX_W-1:0] target_slot,
    output logic              inherit,
    output logic [TIME_W-1:0] victim_deadline,
    output logic [TIME_W-1:0] place_deadline,
    output logic              table_write,
    output logic [ SEQ_W-1:0] floor_q
);

  logic              check_entry_valid;
  logic [ SEQ_W-1:0] check_entry_seq;
  logic              check_forward;
  logic              check_addr_match;
  logic              check_candidate;
  logic [ SEQ_W-1:0] check_target;
  logic              beat_candidate;

  logic [ SEQ_W-1:0] target_offset;
  logic [ SEQ_W-1:0] floor_offset;
  logic [ SEQ_W-1:0] uncommitted_count;
  logic              seal_passed;
  logic [ SEQ_W-1:0] floor_next;
  logic              floor_raise;
  logic              floor_passed;

  logic [TIME_W-1:0] base_deadline;
  logic [TIME_W-1:0] deadline_gap;
  logic              victim_first;

  // Register the entry read at the handshake
  always_ff @(posedge clk) begin
    if (accept) begin
      check_entry_valid <= table_valid;
      check_entry_seq   <= table_seq;
    end
  end

  // Check the entry against the line it names
  // The beat ahead is placed in this cycle and has not written its entry, so a full-cover write
  // of the same doorbell there is taken as the target instead.
  assign check_forward = beat_valid && beat_full && (beat_index == check_index);
  assign check_addr_match = line_addr[check_entry_seq[IDX_W-1:0]] == check_line;
  assign check_candidate = check_full &&
      (check_forward ? check_same_line : (check_entry_valid && check_addr_match));
  assign check_target = check_forward ? place_seq : check_entry_seq;

  always_ff @(posedge clk) begin
    if (check_valid) begin
      beat_candidate <= check_candidate;
      beat_target    <= check_target;
    end
  end

  // Decide the supersede
  // The entry was checked a cycle ago, so the commit and floor tests are made here against the
  // pointers that every earlier beat has already moved. A line past its deadline counts as
  // committed, so a doorbell rung without pause still reaches the device.
  assign target_slot = beat_target[IDX_W-1:0];
  assign target_offset = beat_target - commit;
  assign floor_offset = floor_q - commit;
  assign uncommitted_count = tail - commit;
  assign supersede = place && beat_candidate && (target_offset < uncommitted_count) &&
      (target_offset >= floor_offset) && !line_reached[target_slot] && !seal_passed;

  // Keep both values when every line is committed as the new write opens a line
  // The requester of that commit is stamped with the tail before the new line, so a supersede
  // here would let it pass the cancelled value and its replacement.
  assign seal_passed = seal && !beat_merge;

  // Pass on the earlier deadline
  assign victim_deadline = line_deadline[target_slot];
  assign base_deadline = beat_merge ? open_deadline : beat_deadline;
  assign deadline_gap = victim_deadline - base_deadline;
  assign victim_first = deadline_gap[TIME_W-1];
  assign inherit = supersede && victim_first;
  assign place_deadline = inherit ? victim_deadline : base_deadline;

  // Record full-cover writes and raise the floor
  assign table_write = place && beat_full;
  assign floor_raise = place && beat_db && !beat_full;
  assign floor_passed = (commit_next - commit) > floor_offset;

  always_comb begin
    if (floor_raise) begin
      floor_next = tail_next;
    end else if (floor_passed) begin
      floor_next = commit_next;
    end else begin
      floor_next = floor_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_q <= '0;
    end else if (clear) begin
      floor_q <= clear_seq;
    end else begin
      floor_q <= floor_next;
    end
  end

endmodule
