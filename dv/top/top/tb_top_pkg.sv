package tb_top_pkg;

  localparam int unsigned DUTY_UNITS = 4;

  typedef struct {
    bit              valid;
    longint unsigned start_cycle;
    longint unsigned window_start;
    longint unsigned done_cycle;
    int unsigned     mbs;
    int unsigned     intervals;
    longint unsigned loop_sum;
    longint unsigned loop_max;
    int unsigned     loop_max_mb;
    longint unsigned slot_wait;
    longint unsigned loop_empty;
    longint unsigned bin_count;
    longint unsigned withdrawn_bins;
    int unsigned     pcm_macroblocks;
    longint unsigned pcm_entries;
    longint unsigned coder_cycles;
    longint unsigned coder_clocked;
    longint unsigned output_stall;
    longint unsigned input_starve;
    longint unsigned enabled[DUTY_UNITS];
    longint unsigned loop_enabled[2];
  } frame_stat_t;

  typedef struct {
    int unsigned     index;
    bit              accept;
    int unsigned     width;
    int unsigned     height;
    int unsigned     mbs;
    int unsigned     qp;
    logic [31:0]     luma_addr;
    logic [31:0]     chroma_addr;
    logic [31:0]     luma_stride;
    logic [31:0]     chroma_stride;
    logic [31:0]     size;
    logic [31:0]     slice_mbs;
    logic [31:0]     qp_reg;
    logic [31:0]     target_bits;
    logic [31:0]     byte_cap;
    logic [31:0]     options;
    longint unsigned bin_count;
    longint unsigned bytes;
    bit              full_push;
    bit              alternating;
    longint unsigned mb_bits;
    int unsigned     status;
    int unsigned     idr;
    string           variant;
    bit              after_abort;
    string           name;
  } host_job_t;

  typedef struct {
    int unsigned job;
    int unsigned slot;
  } queued_t;

  typedef struct {
    int unsigned     job;
    int unsigned     status;
    longint unsigned offset;
    longint unsigned bytes;
    frame_stat_t     stat;
  } report_t;

  typedef struct {
    string       label;
    int unsigned qp;
    int unsigned width;
    int unsigned mbs;
    real         loop_average;
    real         loop_cycles;
    real         intervals;
    real         loop_max;
    int unsigned loop_max_mb;
    real         slot_wait;
    real         loop_empty;
    real         end_to_end;
    real         bins_per_mb;
    real         bins_per_cycle;
    real         bins_per_clocked;
    real         coded_bins;
    real         coder_cycles;
    real         output_stall;
    real         input_starve;
    bit          entropy_bound;
    bit          alternating;
    real         interval;
    real         window;
    real         enabled[DUTY_UNITS];
    real         loop_enabled[2];
  } result_t;

endpackage
