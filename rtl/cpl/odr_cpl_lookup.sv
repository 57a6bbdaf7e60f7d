// Tag table lookups of the completion checks

module odr_cpl_lookup
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    // Tag table
    input  tag_state_e                                state       [TAGS],
    input  logic       [     TAGS-1:0]                closed,
    input  logic       [TAG_GEN_W-1:0]                gen         [TAGS],
    input  logic       [          7:0]                next        [TAGS],
    input  logic       [          8:0]                end_byte    [TAGS],
    input  logic       [          6:0]                end_dw      [TAGS],
    input  logic       [     TAGS-1:0]                trigger_wait,
    input  np_kind_e                                  check_kind  [TAGS],
    // Request fields of the completion in the checks
    input  logic       [TAG_IDX_W-1:0]                look_idx,
    output np_kind_e                                  look_kind,
    output logic       [          7:0]                look_next,
    output logic       [          8:0]                look_end,
    output logic       [          6:0]                look_end_dw,
    // State of the completion being judged
    input  logic       [TAG_IDX_W-1:0]                live_idx,
    output logic                                      live_wait,
    output logic       [TAG_GEN_W-1:0]                live_gen,
    output logic                                      live_trigger,
    // State at each start position of the incoming beat
    input  logic       [          1:0][TAG_IDX_W-1:0] screen_idx,
    output logic       [          1:0]                screen_wait,
    output logic       [          1:0][TAG_GEN_W-1:0] screen_gen
);

  logic [TAG_W-1:0]            look_slot;
  logic [TAG_W-1:0]            live_slot;
  logic                        live_known;
  logic [      1:0][TAG_W-1:0] screen_slot;
  logic [      1:0]            screen_known;

  // Map tag fields onto table slots
  // A tracker with fewer tags than the tag field can name treats the unused indices as never
  // waiting, so their completions are unexpected.
  assign look_slot = look_idx[TAG_W-1:0];
  assign live_slot = live_idx[TAG_W-1:0];
  assign live_known = 32'(live_idx) < TAGS;

  assign look_kind = check_kind[look_slot];
  assign look_next = next[look_slot];
  assign look_end = end_byte[look_slot];
  assign look_end_dw = end_dw[look_slot];

  // A tag whose timeout is held waits only for the completions received by its timeout cycle
  assign live_wait = live_known && (state[live_slot] == TAG_WAIT) && !closed[live_slot];
  assign live_gen = gen[live_slot];
  assign live_trigger = live_known && trigger_wait[live_slot] && !closed[live_slot];

  // Look up the tag at each start position, so that the start position selects only the result
  always_comb begin
    for (int pos = 0; pos < 2; pos++) begin
      screen_slot[pos]  = screen_idx[pos][TAG_W-1:0];
      screen_known[pos] = 32'(screen_idx[pos]) < TAGS;
      screen_wait[pos]  = screen_known[pos] && (state[screen_slot[pos]] == TAG_WAIT);
      screen_gen[pos]   = gen[screen_slot[pos]];
    end
  end

endmodule
