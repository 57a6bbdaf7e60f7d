// Read segment selection

module odr_cpl_select
  import odr_pkg::*;
  import odr_cpl_pkg::*;
#(
    parameter  int TAGS  = NP_TAGS,
    localparam int TAG_W = $clog2(TAGS)
) (
    input  logic                       flush,
    // Tag table
    input  tag_state_e                 state      [   TAGS],
    input  rd_shape_t                  shape      [   TAGS],
    input  logic       [     TAGS-1:0] failed,
    // List heads
    input  logic       [  AXI_IDS-1:0] list_valid,
    input  logic       [    TAG_W-1:0] list_head  [AXI_IDS],
    // Read return
    output logic       [  AXI_IDS-1:0] head_valid,
    output logic       [  AXI_IDS-1:0] head_ready,
    output logic       [  AXI_IDS-1:0] head_rlast,
    input  logic                       sel_valid,
    output logic                       sel_ready,
    input  logic       [ AXI_ID_W-1:0] sel_id,
    // Segment taken by the read-out
    output logic                       sel_fire,
    output logic       [TAG_IDX_W-1:0] sel_tag,
    input  logic                       sel_room,
    input  logic       [TAG_IDX_W-1:0] look_tag,
    output rd_shape_t                  look_shape,
    output logic                       look_failed
);

  logic [TAG_W-1:0] look_slot;

  // Show the head of every list to the read return
  always_comb begin
    for (int i = 0; i < AXI_IDS; i++) begin
      head_valid[i] = list_valid[i];
      head_ready[i] = list_valid[i] && (state[list_head[i]] == TAG_READY);
      head_rlast[i] = shape[list_head[i]].rlast;
    end
  end

  // Take the head of the selected list
  assign sel_ready = sel_room && !flush;
  assign sel_fire  = sel_valid && sel_ready;

  always_comb begin
    sel_tag = '0;
    sel_tag[TAG_W-1:0] = list_head[sel_id];
  end

  // Look up the segment being loaded
  assign look_slot   = look_tag[TAG_W-1:0];
  assign look_shape  = shape[look_slot];
  assign look_failed = failed[look_slot];

endmodule
