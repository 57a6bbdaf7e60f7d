// Read segments from one port's completion tracker to the read return

interface odr_rd_if;

  import odr_pkg::*;

  // Head of the port's segment list of each ID
  logic [AXI_IDS-1:0]  head_valid;
  logic [AXI_IDS-1:0]  head_ready;

  // Segment selected for return
  logic                sel_valid;
  logic                sel_ready;
  logic [AXI_ID_W-1:0] sel_id;

  // R beats of the selected segment
  logic                beat_valid;
  logic                beat_ready;
  logic [DATA_W-1:0]   beat_data;
  logic [1:0]          beat_resp;
  logic                beat_last;
  logic                beat_rlast;

  modport src(
      output head_valid, head_ready, sel_ready, beat_valid, beat_data, beat_resp, beat_last,
      output beat_rlast,
      input sel_valid, sel_id, beat_ready
  );

  modport snk(
      input head_valid, head_ready, sel_ready, beat_valid, beat_data, beat_resp, beat_last,
      input beat_rlast,
      output sel_valid, sel_id, beat_ready
  );

  modport mon(
      input head_valid, head_ready, sel_valid, sel_ready, sel_id, beat_valid, beat_ready,
      input beat_data, beat_resp, beat_last, beat_rlast
  );

endinterface
