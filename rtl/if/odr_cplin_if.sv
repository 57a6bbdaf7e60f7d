// Received completions from the inbound path to the completion tracker

interface odr_cplin_if;

  import odr_pkg::*;

  logic                             valid;
  logic                             ready;
  logic                             sop;
  logic                             eop;
  cpl_hdr_t                         hdr;
  logic     [            3:0][31:0] raw;
  logic     [     DATA_W-1:0]       data;
  logic     [DW_PER_BEAT-1:0]       dw_en;
  logic     [ UP_FENCE_W-1:0]       wr_fence;
  logic     [ UP_FENCE_W-1:0]       msi_fence;
  logic                             waiting;

  // Tag lookup for the receive screen
  logic     [            1:0][ 7:0] look_tag;
  logic     [            1:0]       look_waiting;
  logic     [            1:0]       look_start;

  // Upstream fence counters, free running
  logic     [ UP_FENCE_W-1:0]       bresp_count;
  logic     [ UP_FENCE_W-1:0]       msi_count;

  // hdr, raw, waiting and the two fences are valid on the sop beat. Payload DW n of the completion
  // is on lane (lower_addr[4:2] + n) mod 8, so beat k covers the 32-byte block at
  // (lower_addr & ~31) + 32 k, and dw_en marks the lanes that carry payload. A completion
  // without data is one beat with dw_en clear. A CplD that ended before its Length still takes
  // the beats of its Length, and dw_en is clear on the lanes of the DWs that never arrived. The
  // completion may be released to the host once bresp_count has reached wr_fence and msi_count
  // has reached msi_fence.
  // look_tag holds the tag fields of a completion header at the port's input, one for each start
  // position (DW0, DW4), and look_waiting tells in the same cycle whether that tag's request waits
  // for a completion at that generation. look_start marks the start position at which the first beat
  // of a completion is taken in this cycle outside containment, so that the tracker can count the
  // completions that the screen found waiting until the checks judge them.
  // waiting carries look_waiting of the completion's start beat.

  modport src(
      output valid, sop, eop, hdr, raw, data, dw_en, wr_fence, msi_fence, waiting, bresp_count,
      output msi_count, look_tag, look_start,
      input ready, look_waiting
  );

  modport snk(
      input valid, sop, eop, hdr, raw, data, dw_en, wr_fence, msi_fence, waiting, bresp_count,
      input msi_count, look_tag, look_start,
      output ready, look_waiting
  );

  modport mon(
      input valid, ready, sop, eop, hdr, raw, data, dw_en, wr_fence, msi_fence, waiting,
      input bresp_count, msi_count, look_tag, look_waiting, look_start
  );

endinterface
