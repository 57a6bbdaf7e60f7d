// Completion tracker definitions

package odr_cpl_pkg;

  // Life of a tag
  typedef enum logic [1:0] {
    TAG_FREE  = 2'd0,
    TAG_WAIT  = 2'd1,
    TAG_FENCE = 2'd2,
    TAG_READY = 2'd3
  } tag_state_e;

endpackage
