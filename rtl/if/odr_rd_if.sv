// Read segments from one port's completion tracker to the read return

interface odr_rd_if;

  import odr_pkg::*;

  // Head of the port's segment list of each ID
  logic [ AXI_IDS-1:0] head_valid;
  logic [ AXI_IDS-1:0] head_ready;
  logic [ AXI_IDS-1:0] head_rlast;

  // Segment selected for return
  logic                sel_valid;
  logic                sel_ready;
  logic [AXI_ID_W-1:0] sel_id;

  // R beats of the selected segments, in selection order
  logic                beat_valid;
  logic                beat_ready;
  logic [  DATA_W-1:0] beat_data;
  logic [         1:0] beat_resp;
  logic                beat_last;
  logic                beat_rlast;

  // head_ready and head_rlast are valid while head_valid is set, and change only when the
  // head is selected. A selection removes the head from the ID's list at the handshake, so
  // the head flags show the next segment from the following cycle. beat_last ends a segment
  // and beat_rlast, with it, ends the AXI read.

  modport src(
      output head_valid, head_ready, head_rlast, sel_ready, beat_valid, beat_data, beat_resp,
      output beat_last, beat_rlast,
      input sel_valid, sel_id, beat_ready
  );

  modport snk(
      input head_valid, head_ready, head_rlast, sel_ready, beat_valid, beat_data, beat_resp,
      input beat_last, beat_rlast,
      output sel_valid, sel_id, beat_ready
  );

  modport mon(
      input head_valid, head_ready, head_rlast, sel_valid, sel_ready, sel_id, beat_valid,
      input beat_ready, beat_data, beat_resp, beat_last, beat_rlast
  );

endinterface
