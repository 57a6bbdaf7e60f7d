// Odemira-RC shared definitions

package odr_pkg;

  // Datapath widths
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int DW_PER_BEAT = DATA_W / 32;
  localparam int DW_IDX_W = $clog2(DW_PER_BEAT);
  localparam int ADDR_W = 64;
  localparam int LINE_BYTES = 64;
  localparam int LINE_W = LINE_BYTES * 8;
  localparam int LINE_DWS = LINE_BYTES / 4;
  localparam int LINE_OFF_W = $clog2(LINE_BYTES);
  localparam int LINE_ADDR_W = ADDR_W - LINE_OFF_W;
  localparam int BEAT_OFF_W = $clog2(STRB_W);
  localparam int BEAT_ADDR_W = ADDR_W - BEAT_OFF_W;

  // Host interfaces
  localparam int AXI_ID_W = 4;
  localparam int AXI_IDS = 1 << AXI_ID_W;
  localparam int AXI_LEN_W = 8;
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // Per-port resources
  localparam int NP_TAGS = 64;
  localparam int TAG_IDX_W = $clog2(NP_TAGS);
  localparam int TAG_GEN_W = 2;
  localparam int DB_MAX = 64;
  localparam int DB_IDX_W = $clog2(DB_MAX);
  localparam int DB_CNT_W = DB_IDX_W + 1;
  localparam int RX_NP_DEPTH = 32;
  localparam int DMA_WR_OUTSTANDING = 16;
  localparam int DMA_RD_OUTSTANDING = 64;

  // Host read and configuration requests
  localparam int NP_LEN_W = 7;
  localparam int HOST_B_SLOT_W = 2;
  localparam int UP_FENCE_W = 16;

  typedef enum logic [1:0] {
    NP_MRD   = 2'd0,
    NP_CFGRD = 2'd1,
    NP_CFGWR = 2'd2
  } np_kind_e;

  // How one read segment maps onto R beats: the byte address of its first beat within the
  // 256-byte block, the AXI size, the beat count minus one, and whether it ends the read
  typedef struct packed {
    logic [7:0] addr;
    logic [2:0] size;
    logic [7:0] beats_m1;
    logic       rlast;
  } rd_shape_t;

  // Received completion header fields
  typedef struct packed {
    logic [15:0] completer_id;
    logic [2:0]  status;
    logic        bcm;
    logic [11:0] byte_count;
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [6:0]  lower_addr;
    logic [9:0]  length;
    logic        has_data;
    logic        poisoned;
  } cpl_hdr_t;

  // Flow-control credit fields
  localparam int FC_HDR_W = 8;
  localparam int FC_DATA_W = 12;

  // AXI response codes
  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;
  localparam logic [1:0] AXI_DECERR = 2'b11;

  // AXI burst type
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // TLP format and type, byte 0 of DW0
  localparam logic [2:0] FMT_3DW_NODATA = 3'b000;
  localparam logic [2:0] FMT_4DW_NODATA = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;

  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCKED = 5'b01011;
  localparam logic [1:0] TYPE_MSG_HI = 2'b10;

  // Completion status
  localparam logic [2:0] CPL_SC = 3'b000;
  localparam logic [2:0] CPL_UR = 3'b001;
  localparam logic [2:0] CPL_CRS = 3'b010;
  localparam logic [2:0] CPL_CA = 3'b100;

  // Error message codes
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;

  // Largest Max Payload Size and completion boundary code, 128 << code bytes
  localparam int SIZE_CODE_W = 3;
  localparam logic [SIZE_CODE_W-1:0] MPS_4096 = SIZE_CODE_W'(5);

  // Header DW0, PCIe figure order with byte 0 in bits 31:24
  typedef struct packed {
    logic [2:0] fmt;
    logic [4:0] typ;
    logic       t9;
    logic [2:0] tc;
    logic       t8;
    logic       attr2;
    logic       ln;
    logic       th;
    logic       td;
    logic       ep;
    logic [1:0] attr;
    logic [1:0] at;
    logic [9:0] length;
  } tlp_dw0_t;

  // Request DW1
  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic [3:0]  last_be;
    logic [3:0]  first_be;
  } tlp_req_dw1_t;

  // Completion DW1 and DW2
  typedef struct packed {
    logic [15:0] completer_id;
    logic [2:0]  status;
    logic        bcm;
    logic [11:0] byte_count;
  } tlp_cpl_dw1_t;

  typedef struct packed {
    logic [15:0] requester_id;
    logic [7:0]  tag;
    logic        rsvd;
    logic [6:0]  lower_addr;
  } tlp_cpl_dw2_t;

  // Configuration request DW2
  typedef struct packed {
    logic [7:0] bus;
    logic [4:0] dev;
    logic [2:0] func;
    logic [3:0] rsvd;
    logic [3:0] ext_reg;
    logic [5:0] reg_num;
    logic [1:0] rsvd_lo;
  } tlp_cfg_dw2_t;

  // Error types, one status bit and one counter each
  typedef enum logic [3:0] {
    ERR_MALFORMED    = 4'd0,
    ERR_MSG_FATAL    = 4'd1,
    ERR_MSG_NONFATAL = 4'd2,
    ERR_MSG_COR      = 4'd3,
    ERR_AXI_RESP     = 4'd4,
    ERR_TX_STALL     = 4'd5,
    ERR_CPL_TIMEOUT  = 4'd6,
    ERR_CPL_UNEXP    = 4'd7,
    ERR_POISONED     = 4'd8,
    ERR_CPL_UR       = 4'd9,
    ERR_CPL_CA       = 4'd10,
    ERR_CPL_CRS      = 4'd11,
    ERR_UNSUP_REQ    = 4'd12,
    ERR_SW_TRIGGER   = 4'd13,
    ERR_LINK_DOWN    = 4'd14,
    ERR_MSG_DROPPED  = 4'd15
  } err_type_e;

  localparam int ERR_TYPES = 16;

  // Errors of one code in one cycle, up to two from the receive report, one from the completion
  // checks and two from the DMA responses
  localparam int ERR_STEP_W = 3;

  // Reset values of the class and trigger registers, 1 is fatal or containing
  localparam logic [ERR_TYPES-1:0] ERR_CLASS_RESET = 16'h6033;
  localparam logic [ERR_TYPES-1:0] ERR_TRIGGER_RESET = 16'h6033;

  // Software trigger and link down contain whatever ERR_TRIGGER holds
  localparam logic [ERR_TYPES-1:0] ERR_TRIGGER_ALWAYS = 16'h6000;

  // Window and port settings
  typedef struct packed {
    logic                   mem_en;
    logic                   mem_combine;
    logic [5:0]             mem_size_log2;
    logic [ADDR_W-1:12]     mem_axi_base;
    logic [ADDR_W-1:12]     mem_pcie_base;
    logic                   cfg_en;
    logic [ADDR_W-1:20]     cfg_axi_base;
    logic                   db_en;
    logic [ADDR_W-1:12]     db_base;
    logic [3:0]             db_stride_log2;
    logic [DB_CNT_W-1:0]    db_count;
    logic [15:0]            hold_limit;
    logic [15:0]            requester_id;
    logic [7:0]             sec_bus;
    logic [SIZE_CODE_W-1:0] mps;
    logic                   rcb128;
    logic [SIZE_CODE_W-1:0] cpl_boundary;
  } port_cfg_t;

  // Global settings
  localparam int TIMEOUT_US_W = 20;

  typedef struct packed {
    logic                    err_all_ones;
    logic                    msi_en;
    logic [ADDR_W-1:2]       msi_base;
    logic [ADDR_W-1:2]       msi_mask;
    logic [15:0]             tick_prescale;
    logic [TIMEOUT_US_W-1:0] cpl_timeout_us;
    logic [TIMEOUT_US_W-1:0] stall_timeout_us;
  } glb_cfg_t;

  // Counter events of one port, each a one-cycle pulse
  typedef struct packed {
    logic db_write;
    logic merge;
    logic supersede;
  } wcb_evt_t;

  typedef struct packed {
    logic mwr_tlp;
    logic db_tlp;
    logic np_req;
  } tx_evt_t;

  // Credit state of one type as seen by software
  typedef struct packed {
    logic                 init;
    logic                 hdr_inf;
    logic                 data_inf;
    logic [FC_HDR_W-1:0]  hdr_limit;
    logic [FC_DATA_W-1:0] data_limit;
    logic [FC_HDR_W-1:0]  hdr_used;
    logic [FC_DATA_W-1:0] data_used;
  } credit_stat_t;

  // Containment and error controls of one port from the register file, one-cycle pulses
  // except the trigger mask
  typedef struct packed {
    logic                 sw_trigger;
    logic                 arm;
    logic                 release_req;
    logic                 log_clear;
    logic [ERR_TYPES-1:0] err_clear;
    logic [ERR_TYPES-1:0] err_trigger;
  } port_ctl_t;

  // First-error log
  typedef struct packed {
    logic             valid;
    logic             has_hdr;
    err_type_e        code;
    logic [3:0][31:0] hdr;
  } err_log_t;

  // Status of one port for the register file
  typedef struct packed {
    wcb_evt_t                             wcb_evt;
    tx_evt_t                              tx_evt;
    credit_stat_t                         credit_p;
    credit_stat_t                         credit_np;
    credit_stat_t                         credit_cpl;
    logic                                 link_up;
    logic [ERR_TYPES-1:0][ERR_STEP_W-1:0] err_evt;
    logic [ERR_TYPES-1:0]                 err_status;
    err_log_t                             err_log;
    logic                                 contained;
    logic                                 drained;
    logic                                 armed;
    logic [TAG_IDX_W:0]                   tags_used;
  } port_stat_t;

endpackage
