// -----------------------------------------------------------------------------
// kvr_frm_typedef.svh : Kinvara-FRM unit request and response types
// -----------------------------------------------------------------------------

`ifndef KVR_FRM_TYPEDEF_SVH
`define KVR_FRM_TYPEDEF_SVH

// Declares every configuration-dependent type in the calling scope. The top
// and each unit testbench call it once with their kvr_frm_cfg_t parameter and
// pass the types to the units as type parameters.
`define KVR_FRM_TYPEDEF_ALL(Cfg)                                               \
  typedef logic [Cfg.NumLanes-1:0][kvr_frm_pkg::WordWidth-1:0] kvr_frm_beat_t; \
                                                                               \
  typedef struct packed {                                                      \
    kvr_frm_beat_t                       data;                                 \
    kvr_frm_pkg::kvr_frm_kind_e          kind;                                 \
    logic [kvr_frm_pkg::ModeWidth-1:0]   mode;                                 \
  } kvr_frm_line_row_t;                                                        \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    logic                                align;                                \
    logic [kvr_frm_pkg::WordWidth-1:0]   word;                                 \
  } kvr_frm_lane_word_t;                                                       \
                                                                               \
  typedef struct packed {                                                      \
    logic                                locked;                               \
    logic                                number_valid;                         \
    logic [kvr_frm_pkg::LaneIdWidth-1:0] number;                               \
  } kvr_frm_lane_lock_t;                                                       \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    logic                                first;                                \
    kvr_frm_beat_t                       data;                                 \
  } kvr_frm_row_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                                aligned;                              \
    logic                                skew_error;                           \
    logic                                align_loss;                           \
    logic [Cfg.NumLanes-1:0][kvr_frm_pkg::skew_w(Cfg)-1:0] skew;               \
  } kvr_frm_deskew_state_t;                                                    \
                                                                               \
  typedef struct packed {                                                      \
    logic [kvr_frm_pkg::ModeWidth-1:0]   mode;                                 \
    logic                                fec;                                  \
    logic                                loss;                                 \
    logic                                first;                                \
  } kvr_frm_out_user_t;                                                        \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    logic                                last;                                 \
    kvr_frm_out_user_t                   user;                                 \
    kvr_frm_beat_t                       data;                                 \
  } kvr_frm_out_row_t;                                                         \
                                                                               \
  typedef struct packed {                                                      \
    kvr_frm_pkg::kvr_frm_frame_event_t   frame;                                \
    logic [Cfg.NumLanes-1:0]             bip_error;                            \
  } kvr_frm_rx_event_t;

`endif
