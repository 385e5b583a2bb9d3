// -----------------------------------------------------------------------------
// kvr_typedef.svh : unit request and response types of one config
// -----------------------------------------------------------------------------

`ifndef KVR_TYPEDEF_SVH
`define KVR_TYPEDEF_SVH

// Declares every configuration-dependent type in the calling scope. The top
// and each unit testbench call it once with their kvr_cfg_t parameter and pass
// the types to the units as type parameters.
`define KVR_TYPEDEF_ALL(Cfg)                                                   \
  typedef logic [Cfg.ZMax-1:0][Cfg.AppWidth-1:0] kvr_app_col_t;                \
  typedef logic [Cfg.ZMax-1:0][Cfg.LlrWidth-1:0] kvr_llr_col_t;                \
  typedef logic [Cfg.ZMax-1:0] kvr_bit_col_t;                                  \
                                                                               \
  typedef struct packed {                                                      \
    logic [kvr_pkg::col_w(Cfg)-1:0]   col;                                     \
    logic [kvr_pkg::shift_w(Cfg)-1:0] shift;                                   \
    logic [kvr_pkg::pos_w(Cfg)-1:0]   worder;                                  \
    logic                             last;                                    \
  } kvr_edge_t;                                                                \
                                                                               \
  typedef struct packed {                                                      \
    logic                             valid;                                   \
    logic                             fin;                                     \
    logic [kvr_pkg::SlotWidth-1:0]    slot;                                    \
    logic [kvr_pkg::layer_w(Cfg)-1:0] layer;                                   \
    logic [kvr_pkg::pos_w(Cfg)-1:0]   pos;                                     \
    logic                             first;                                   \
    logic                             last;                                    \
    logic                             iter0;                                   \
    logic [kvr_pkg::col_w(Cfg)-1:0]   col;                                     \
    logic [kvr_pkg::shift_w(Cfg)-1:0] shift;                                   \
    logic [kvr_pkg::shift_w(Cfg)-1:0] delta;                                   \
    logic [kvr_pkg::z_w(Cfg)-1:0]     z;                                       \
  } kvr_rd_edge_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                             valid;                                   \
    logic [kvr_pkg::SlotWidth-1:0]    slot;                                    \
    logic [kvr_pkg::layer_w(Cfg)-1:0] layer;                                   \
    logic [kvr_pkg::pos_w(Cfg)-1:0]   pos;                                     \
    logic                             first;                                   \
    logic                             last;                                    \
    logic [kvr_pkg::z_w(Cfg)-1:0]     z;                                       \
  } kvr_wr_step_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                             valid;                                   \
    logic [kvr_pkg::SlotWidth-1:0]    slot;                                    \
    logic                             last;                                    \
    logic [kvr_pkg::col_w(Cfg)-1:0]   col;                                     \
    logic [kvr_pkg::shift_w(Cfg)-1:0] shift;                                   \
    kvr_app_col_t                     data;                                    \
  } kvr_wb_t;                                                                  \
                                                                               \
  typedef struct packed {                                                      \
    logic                          chk_valid;                                  \
    logic [kvr_pkg::SlotWidth-1:0] chk_slot;                                   \
    logic                          chk_ok;                                     \
    logic                          flip_valid;                                 \
    logic [kvr_pkg::SlotWidth-1:0] flip_slot;                                  \
    logic                          flip_last;                                  \
    logic                          flip_any;                                   \
  } kvr_cnu_rpt_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    kvr_app_col_t                     data;                                    \
    logic [kvr_pkg::shift_w(Cfg)-1:0] delta;                                   \
    logic [kvr_pkg::z_w(Cfg)-1:0]     z;                                       \
  } kvr_rot_req_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic [Cfg.WeightWidth-1:0] weight;                                        \
    logic [Cfg.OffsetWidth-1:0] offset;                                        \
  } kvr_wt_t;                                                                  \
                                                                               \
  typedef struct packed {                                                      \
    logic                            valid;                                    \
    logic [kvr_pkg::edge_w(Cfg)-1:0] edge_base;                                \
    logic [kvr_pkg::CountWidth-1:0]  edge_count;                               \
  } kvr_wt_start_t;                                                            \
                                                                               \
  typedef struct packed {                                                      \
    logic                            valid;                                    \
    logic                            write;                                    \
    logic [kvr_pkg::iter_w(Cfg)-1:0] iter;                                     \
    logic [kvr_pkg::edge_w(Cfg)-1:0] edge_index;                               \
    kvr_wt_t                         wt;                                       \
  } kvr_wt_host_req_t;                                                         \
                                                                               \
  typedef struct packed {                                                      \
    logic    valid;                                                            \
    kvr_wt_t wt;                                                               \
  } kvr_wt_host_rsp_t;                                                         \
                                                                               \
  typedef struct packed {                                                      \
    logic                            valid;                                    \
    logic                            write;                                    \
    logic [kvr_pkg::edge_w(Cfg)-1:0] edge_index;                               \
    kvr_edge_t                       entry;                                    \
  } kvr_edge_host_req_t;                                                       \
                                                                               \
  typedef struct packed {                                                      \
    logic      valid;                                                          \
    kvr_edge_t entry;                                                          \
  } kvr_edge_host_rsp_t;                                                       \
                                                                               \
  typedef struct packed {                                                      \
    kvr_pkg::kvr_job_t             job;                                        \
    kvr_pkg::kvr_prof_t            prof;                                       \
    logic [kvr_pkg::SlotWidth-1:0] slot;                                       \
    logic                          len_err;                                    \
  } kvr_frame_t;                                                               \
                                                                               \
  typedef struct packed {                                                      \
    logic                          valid;                                      \
    logic [kvr_pkg::SlotWidth-1:0] slot;                                       \
    logic [kvr_pkg::col_w(Cfg)-1:0] col;                                       \
  } kvr_slot_rd_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    kvr_pkg::kvr_job_t    job;                                                 \
    kvr_pkg::kvr_prof_t   prof;                                                \
    logic [kvr_pkg::SlotWidth-1:0] slot;                                       \
    kvr_pkg::kvr_result_t result;                                              \
  } kvr_fin_job_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                 valid;                                               \
    kvr_pkg::kvr_result_t result;                                              \
  } kvr_retire_t;                                                              \
                                                                               \
  typedef struct packed {                                                      \
    logic                           valid;                                     \
    logic [kvr_pkg::col_w(Cfg)-1:0] col;                                       \
  } kvr_copy_wr_t;

`endif
