// Slice-wide types

`ifndef PLC_SETS
`define PLC_SETS 2048
`endif
`ifndef PLC_TAGS
`define PLC_TAGS 8
`endif
`ifndef PLC_SB_LINES
`define PLC_SB_LINES 64
`endif

package plc_pkg;

  // Geometry
  localparam int unsigned SETS = `PLC_SETS;
  localparam int unsigned TAGS = `PLC_TAGS;
  localparam int unsigned SB_LINES = `PLC_SB_LINES;
  localparam int unsigned ROW_SLOTS = 256;
  localparam int unsigned BANKS = 8;

  localparam int unsigned ADDR_W = 48;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 8;
  localparam int unsigned USER_W = 16;
  localparam int unsigned NEAR_ID_W = 7;
  localparam int unsigned FAR_ID_W = 8;
  localparam int unsigned NEAR_AXI_ADDR_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned LINE_W = $clog2(SB_LINES);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = ADDR_W - OFFSET_W - LINE_W - SLICE_W - SET_W;
  localparam int unsigned SLOT_W = $clog2(ROW_SLOTS);
  localparam int unsigned RANK_W = $clog2(TAGS);
  localparam int unsigned WAY_W = $clog2(TAGS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned BANK_SETS = SETS / BANKS;
  localparam int unsigned NEAR_ADDR_W = SET_W + SLOT_W + OFFSET_W;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;
  localparam int unsigned SB_ADDR_W = TAG_W + SET_W;
  localparam int unsigned COUNT_W = $clog2(SB_LINES + 1);

  // Predictor
  localparam int unsigned KEY_W = 22;
  localparam int unsigned PRED_SETS = 512;
  localparam int unsigned PRED_WAYS = 4;
  localparam int unsigned PRED_IDX_W = 9;
  localparam int unsigned PRED_PTAG_W = 13;

  // Buffers
  localparam int unsigned RBUF_ENTRIES = 256;
  localparam int unsigned FRB_ENTRIES = 160;
  localparam int unsigned WDB_ENTRIES = 32;
  localparam int unsigned WBB_ENTRIES = 192;
  localparam int unsigned MOVE_ENTRIES = 16;
  localparam int unsigned RBUF_IDX_W = $clog2(RBUF_ENTRIES);
  localparam int unsigned FRB_IDX_W = $clog2(FRB_ENTRIES);
  localparam int unsigned WDB_IDX_W = $clog2(WDB_ENTRIES);
  localparam int unsigned WBB_IDX_W = $clog2(WBB_ENTRIES);
  localparam int unsigned MOVE_IDX_W = $clog2(MOVE_ENTRIES);
  localparam int unsigned BUF_IDX_W = 8;

  // Execution resources
  localparam int unsigned MSHRS = 16;
  localparam int unsigned MSHR_W = $clog2(MSHRS);
  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned HOLD_ENTRIES = 32;
  localparam int unsigned HOLD_IDX_W = $clog2(HOLD_ENTRIES);
  localparam int unsigned NEAR_RD_MAX = 64;
  localparam int unsigned NEAR_WR_MAX = 64;
  localparam int unsigned FAR_RD_MAX = FRB_ENTRIES;
  localparam int unsigned VSEL_LATENCY = 3;

  // AXI response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Tag state
  typedef enum logic [1:0] {
    LS_ABSENT  = 2'd0,
    LS_FETCHED = 2'd1,
    LS_CLEAN   = 2'd2,
    LS_DIRTY   = 2'd3
  } line_state_e;

  typedef enum logic [1:0] {
    POLICY_LRU_EXPAND = 2'd0,
    POLICY_MAX_AVG    = 2'd1,
    POLICY_MAX_MIN    = 2'd2
  } policy_e;

  typedef logic [SB_LINES-1:0] line_vec_t;
  typedef logic [KEY_W-1:0] pred_key_t;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] start;
    line_state_e [SB_LINES-1:0] state;
    logic [1:0] level;
    pred_key_t key;
  } tag_entry_t;

  typedef struct packed {
    logic [TAGS-1:0][RANK_W-1:0] rank;
    tag_entry_t [TAGS-1:0] way;
  } tag_set_t;

  localparam int unsigned TAG_SET_W = $bits(tag_set_t);

  // Decision-affecting configuration, applied in acceptance order
  typedef struct packed {
    policy_e policy;
    logic [2:0][7:0] thresh;
    line_vec_t default_fp;
  } cfg_t;

  // Acceptance-order request into the tag pipeline
  typedef enum logic [2:0] {
    REQ_READ   = 3'd0,
    REQ_WRITE  = 3'd1,
    REQ_MARKER = 3'd2,
    REQ_MAINT  = 3'd3,
    REQ_DEBUG  = 3'd4,
    REQ_ILLEGAL = 3'd5,
    REQ_REPAIR = 3'd6
  } req_kind_e;

  typedef enum logic [1:0] {
    MARK_POLICY = 2'd0,
    MARK_THRESH = 2'd1,
    MARK_FP_LO  = 2'd2,
    MARK_FP_HI  = 2'd3
  } marker_e;

  typedef struct packed {
    req_kind_e kind;
    logic [TAG_W-1:0] tag;
    logic [SET_W-1:0] set;
    logic [LINE_W-1:0] line;
    logic [USER_W-1:0] hint;
    logic [RBUF_IDX_W-1:0] rbuf;
    logic [WDB_IDX_W-1:0] wdb;
    logic full;
    // Marker, maintenance and debug payload
    marker_e marker;
    logic [31:0] data;
    logic maint_flush;
    logic maint_last;
    logic [WAY_W-1:0] dbg_way;
    // Repair record of a failed fill
    logic [MSHR_W-1:0] record;
  } pipe_req_t;

  // Near port operations
  // Read destination or write source of a near operation
  typedef enum logic [2:0] {
    NBUF_RBUF = 3'd0,
    NBUF_WBB  = 3'd1,
    NBUF_MOVE = 3'd2,
    NBUF_WDB  = 3'd3,
    NBUF_FRB  = 3'd4
  } near_buf_e;

  typedef struct packed {
    logic write;
    logic [SET_W-1:0] set;
    logic [SLOT_W-1:0] slot;
    near_buf_e buffer;
    logic [BUF_IDX_W-1:0] index;
  } near_req_t;

  // Held request, released by its operation
  typedef struct packed {
    near_req_t req;
    logic [MSHR_W-1:0] mshr;
    logic [SB_ADDR_W-1:0] sb;
    logic [LINE_W-1:0] line;
    logic full;
    logic failed;
    logic rel;
    // Demanded request of the miss that allocated the MSHR
    logic demand;
  } hold_req_t;

  // Hazard CAM lookup
  typedef struct packed {
    logic [SB_ADDR_W-1:0] sb;
    logic [LINE_W-1:0] line;
  } cam_query_t;

  typedef struct packed {
    logic hit;
    logic [MSHR_W-1:0] mshr;
    logic failed;
  } cam_result_t;

  // Repair step of a failed far read, queued for the acceptance order
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SET_W-1:0] set;
    logic [MSHR_W-1:0] record;
  } repair_req_t;

  // Request answered SLVERR without a near access
  typedef struct packed {
    logic write;
    logic [BUF_IDX_W-1:0] index;
  } fail_resp_t;

  // Structural operation handed to the miss engine
  typedef enum logic [1:0] {
    OP_FILL     = 2'd0,
    OP_GROW     = 2'd1,
    OP_RELOCATE = 2'd2,
    OP_EVICT_NB = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] start;
    line_vec_t present;
    line_vec_t fetch;
    logic [LINE_W-1:0] line;
    logic [TAG_W-1:0] nb_tag;
    logic [SLOT_W-1:0] nb_old_start;
    logic [SLOT_W-1:0] nb_new_start;
    line_vec_t nb_present;
  } mshr_alloc_t;

  // Evicted residents of one decision
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] start;
    line_vec_t present;
    line_vec_t dirty;
  } victim_t;

  typedef struct packed {
    logic [SET_W-1:0] set;
    logic [TAGS-1:0] mask;
    victim_t [TAGS-1:0] victim;
  } victim_group_t;

  // Far port traffic
  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] line;
  } far_rd_req_t;

  typedef struct packed {
    logic [MSHR_W-1:0] mshr;
    logic [LINE_W-1:0] line;
    logic [FRB_IDX_W-1:0] frb;
    logic error;
  } far_fill_t;

  typedef struct packed {
    logic [LINE_ADDR_W-1:0] line_addr;
    logic [WBB_IDX_W-1:0] wbb;
  } far_wr_req_t;

  // Predictor
  typedef struct packed {
    pred_key_t key;
  } pred_lookup_t;

  typedef struct packed {
    logic hit;
    line_vec_t footprint;
  } pred_result_t;

  typedef struct packed {
    pred_key_t key;
    line_vec_t used;
  } pred_update_t;

  // Victim selector
  typedef struct packed {
    logic [TAGS-1:0] valid;
    logic [TAGS-1:0][SLOT_W-1:0] start;
    logic [TAGS-1:0][SLOT_W:0] size;
    logic [TAGS-1:0][RANK_W-1:0] rank;
    policy_e policy;
    logic [SLOT_W:0] need;
  } vsel_req_t;

  typedef struct packed {
    logic [SLOT_W-1:0] place;
    logic [TAGS-1:0] evict;
    logic [WAY_W-1:0] way;
  } vsel_result_t;

  typedef enum logic [1:0] {
    BM_GROW     = 2'd0,
    BM_RELOCATE = 2'd1,
    BM_EVICT    = 2'd2
  } bm_case_e;

  typedef struct packed {
    logic [TAGS-1:0] valid;
    logic [TAGS-1:0][SLOT_W-1:0] start;
    logic [TAGS-1:0][SLOT_W:0] size;
    logic [WAY_W-1:0] way;
  } bm_req_t;

  typedef struct packed {
    bm_case_e bm_case;
    logic [WAY_W-1:0] neighbor;
    logic [SLOT_W-1:0] new_start;
  } bm_result_t;

  // Decision trace
  typedef enum logic [2:0] {
    TRACE_NONE        = 3'd0,
    TRACE_SB_MISS     = 3'd1,
    TRACE_BM_GROW     = 3'd2,
    TRACE_BM_RELOCATE = 3'd3,
    TRACE_BM_EVICT    = 3'd4,
    TRACE_MAINT       = 3'd5,
    TRACE_REPAIR      = 3'd6
  } trace_kind_e;

  typedef struct packed {
    logic [31:0] order;
    trace_kind_e kind;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
    logic [SLOT_W-1:0] start;
    logic [TAGS-1:0] evict_mask;
    logic [TAGS-1:0][TAG_W-1:0] evict_tag;
    logic [TAGS-1:0][SLOT_W-1:0] evict_start;
    logic [SLOT_W-1:0] reloc_start;
  } trace_t;

  localparam int unsigned TRACE_W = $bits(trace_t);

  // Tag-debug readout
  typedef struct packed {
    tag_entry_t entry;
    logic [RANK_W-1:0] rank;
  } dbg_data_t;

  // Counter events, one pulse per count
  typedef struct packed {
    logic hit;
    logic sb_miss;
    logic bm_grow;
    logic bm_relocate;
    logic bm_evict;
    logic pred_hit;
    logic pred_miss;
    logic [COUNT_W-1:0] lines_fetched;
    logic [10:0] lines_used;
    logic [10:0] lines_unused;
    logic signed [SLOT_W+5:0] hole_delta;
  } pipe_events_t;

  typedef enum logic [2:0] {
    ERR_NONE    = 3'd0,
    ERR_NEAR_RD = 3'd1,
    ERR_NEAR_WR = 3'd2,
    ERR_FAR_RD  = 3'd3,
    ERR_FAR_WR  = 3'd4
  } err_kind_e;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    logic [ADDR_W-1:0] addr;
  } err_event_t;

  // Line vector helpers
  typedef line_state_e [SB_LINES-1:0] state_vec_t;

  function automatic line_vec_t present_of(input state_vec_t state);
    line_vec_t vec;
    for (int j = 0; j < SB_LINES; j++) vec[j] = state[j] != LS_ABSENT;
    return vec;
  endfunction

  function automatic line_vec_t used_of(input state_vec_t state);
    line_vec_t vec;
    for (int j = 0; j < SB_LINES; j++) vec[j] = state[j][1];
    return vec;
  endfunction

  function automatic line_vec_t dirty_of(input state_vec_t state);
    line_vec_t vec;
    for (int j = 0; j < SB_LINES; j++) vec[j] = state[j] == LS_DIRTY;
    return vec;
  endfunction

  function automatic logic [COUNT_W-1:0] count_of(input line_vec_t vec);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int j = 0; j < SB_LINES; j++) count = count + COUNT_W'(vec[j]);
    return count;
  endfunction

  // Early-update level reached by a used count
  function automatic logic [1:0] level_for(input logic [COUNT_W-1:0] used_count,
                                           input logic [2:0][7:0] thresh);
    logic [1:0] level;
    level = '0;
    for (int k = 0; k < 3; k++) begin
      if (thresh[k] != '0 && 8'(used_count) >= thresh[k]) level = 2'(k + 1);
    end
    return level;
  endfunction

  // Predictor key of a request
  function automatic pred_key_t pred_key(input logic [USER_W-1:0] hint,
                                         input logic [LINE_W-1:0] line);
    logic [5:0] line6;
    line6 = 6'(line);
    return {hint, line6};
  endfunction

  function automatic logic [PRED_IDX_W-1:0] pred_index(input pred_key_t key);
    return key[8:0] ^ key[17:9] ^ {5'b0, key[21:18]};
  endfunction

  function automatic logic [PRED_PTAG_W-1:0] pred_ptag(input pred_key_t key);
    return key[21:9];
  endfunction

endpackage
