// Arneb-ATTN shared definitions

package arn_pkg;

  // Configuration
  typedef struct packed {
    int unsigned HEAD_DIM;
    int unsigned HEADS_PER_PASS;
    int unsigned NUM_SEQ;
    int unsigned NUM_RINGS;
    int unsigned MAX_LAYERS;
    int unsigned MAX_KV_HEADS;
    int unsigned POOL_PAGES;
    int unsigned STAGING_SLOTS;
    int unsigned TC_ENTRIES;
    int unsigned HZ_ENTRIES;
    int unsigned KV_OUTSTANDING;
    int unsigned JOB_SLOTS;
    int unsigned MAX_CHUNK;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      HEAD_DIM: 128,
      HEADS_PER_PASS: 8,
      NUM_SEQ: 256,
      NUM_RINGS: 4,
      MAX_LAYERS: 64,
      MAX_KV_HEADS: 16,
      POOL_PAGES: 65536,
      STAGING_SLOTS: 32,
      TC_ENTRIES: 512,
      HZ_ENTRIES: 64,
      KV_OUTSTANDING: 32,
      JOB_SLOTS: 32,
      MAX_CHUNK: 256
  };

  // Reduced pools for fast simulation; every other size at its default
  localparam cfg_t CFG_SIM = '{
      HEAD_DIM: 128,
      HEADS_PER_PASS: 8,
      NUM_SEQ: 256,
      NUM_RINGS: 4,
      MAX_LAYERS: 64,
      MAX_KV_HEADS: 16,
      POOL_PAGES: 2048,
      STAGING_SLOTS: 32,
      TC_ENTRIES: 512,
      HZ_ENTRIES: 64,
      KV_OUTSTANDING: 32,
      JOB_SLOTS: 32,
      MAX_CHUNK: 256
  };

  // Reduced sizes for the layout of units past the layout rule's cell count
  // (fewer sequences, layers, slots, table lines, heads a pass and
  // dimensions); the units that pass whole are laid out at CFG_DEFAULT
  localparam cfg_t CFG_LAYOUT = '{
      HEAD_DIM: 16,
      HEADS_PER_PASS: 1,
      NUM_SEQ: 16,
      NUM_RINGS: 4,
      MAX_LAYERS: 8,
      MAX_KV_HEADS: 4,
      POOL_PAGES: 2048,
      STAGING_SLOTS: 8,
      TC_ENTRIES: 64,
      HZ_ENTRIES: 16,
      KV_OUTSTANDING: 8,
      JOB_SLOTS: 8,
      MAX_CHUNK: 256
  };

  // Layout of the register unit: CFG_LAYOUT with a scale table of 128 entries, so that
  // each bank stays one register-file macro as at the default instead of falling to flops
  localparam cfg_t CFG_LAYOUT_CSR = '{
      HEAD_DIM: 16,
      HEADS_PER_PASS: 1,
      NUM_SEQ: 16,
      NUM_RINGS: 4,
      MAX_LAYERS: 16,
      MAX_KV_HEADS: 8,
      POOL_PAGES: 2048,
      STAGING_SLOTS: 8,
      TC_ENTRIES: 64,
      HZ_ENTRIES: 16,
      KV_OUTSTANDING: 8,
      JOB_SLOTS: 8,
      MAX_CHUNK: 256
  };

  // Layout of the fetch unit: CFG_LAYOUT with 16 reads in flight a port, so that the
  // partial-word RAMs stay in register-file macros, and 4 staging slots
  localparam cfg_t CFG_LAYOUT_FCH = '{
      HEAD_DIM: 16,
      HEADS_PER_PASS: 1,
      NUM_SEQ: 16,
      NUM_RINGS: 4,
      MAX_LAYERS: 8,
      MAX_KV_HEADS: 4,
      POOL_PAGES: 2048,
      STAGING_SLOTS: 4,
      TC_ENTRIES: 64,
      HZ_ENTRIES: 16,
      KV_OUTSTANDING: 16,
      JOB_SLOTS: 8,
      MAX_CHUNK: 256
  };

  // Field widths, fixed at the largest configuration
  localparam int unsigned ADDR_W = 48;
  localparam int unsigned SYS_DATA_W = 128;
  localparam int unsigned SYS_STRB_W = SYS_DATA_W / 8;
  localparam int unsigned SYS_ID_W = 4;
  localparam int unsigned KV_DATA_W = 512;
  localparam int unsigned KV_STRB_W = KV_DATA_W / 8;
  localparam int unsigned KV_ID_W = 6;
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;

  localparam int unsigned PAGE_ID_W = 17;
  localparam int unsigned LPAGE_W = 16;
  localparam int unsigned POS_W = 21;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned LAYER_W = 6;
  localparam int unsigned LAYERS_MAX = 1 << LAYER_W;
  localparam int unsigned KVH_W = 4;
  localparam int unsigned RING_W = 2;
  localparam int unsigned JOB_W = 5;
  localparam int unsigned STG_W = 5;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned STATUS_W = 8;
  localparam int unsigned HEADS_W = 5;
  localparam int unsigned RES_W = 20;
  localparam int unsigned RING_IDX_W = 16;

  localparam int unsigned TOKENS_PER_PAGE = 32;
  localparam int unsigned ROW_W = 5;
  localparam int unsigned DIM = 128;
  localparam int unsigned PASS_HEADS = 8;
  localparam int unsigned STG_WORD_W = 2048;
  localparam int unsigned STG_WORDS_PER_SLOT = 16;
  localparam int unsigned MAX_POS = (1 << POS_W) - 1;

  // Chunks: C tokens a job, C x H query rows, passes of up to 8 consecutive rows
  localparam int unsigned CHUNK_LEN_W = 9;
  localparam int unsigned CHUNK_LIMIT = 256;
  localparam int unsigned QROW_W = 12;
  localparam int unsigned PASS_W = 10;
  localparam int unsigned LANE_DTOK_W = 3;
  localparam int unsigned LANE_ROWS_W = 4;
  localparam int unsigned SEG_ROWS_W = ROW_W + 1;

  // Global-pool pages a job takes at admission: the pages it starts and a copy spare
  localparam int unsigned ADM_NEW_MAX = (CHUNK_LIMIT + TOKENS_PER_PAGE - 1) / TOKENS_PER_PAGE;
  localparam int unsigned ADM_PAGES_MAX = ADM_NEW_MAX + 1;
  localparam int unsigned ADM_CNT_W = 4;

  // Sys ID assignment, one per client
  localparam int unsigned SYS_RD_CLIENTS = 4;
  localparam int unsigned SYS_RD_CMD = 0;
  localparam int unsigned SYS_RD_BT = 1;
  localparam int unsigned SYS_RD_APP = 2;
  localparam int unsigned SYS_RD_QK = 3;
  localparam int unsigned SYS_WR_CLIENTS = 2;
  localparam int unsigned SYS_WR_BT = 0;
  localparam int unsigned SYS_WR_MRG = 1;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Descriptor opcodes
  typedef enum logic [7:0] {
    OP_NOP = 8'h00,
    OP_JOB = 8'h01,
    OP_OPEN = 8'h02,
    OP_FORK = 8'h03,
    OP_CLOSE = 8'h04,
    OP_ABORT = 8'h05,
    OP_POOL_RESIZE = 8'h06,
    OP_COMMIT = 8'h07
  } opcode_e;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_RETRY = 8'h01,
    ST_ABORTED = 8'h02,
    ST_SEQ_NOT_OPEN = 8'h03,
    ST_BAD_PARAM = 8'h04,
    ST_BT_INVALID = 8'h05,
    ST_READ_ERR = 8'h06,
    ST_WRITE_ERR = 8'h07,
    ST_CONFIG_INVALID = 8'h08,
    ST_SEQ_FAULTED = 8'h09,
    ST_SEQ_STATE = 8'h0A,
    ST_BAD_OPCODE = 8'h0B
  } status_e;

  // Ring length of a local window, R = ceil(W/32) + 1
  function automatic logic [10:0] ring_length(input logic [15:0] window);
    return 11'((17'(window) + 17'd31) >> 5) + 11'd1;
  endfunction

  // Error status bits beyond the status codes
  localparam int unsigned ERR_BIT_RING_HALT = 16;
  localparam int unsigned ERR_BIT_SHADOW_DROP = 17;
  localparam int unsigned ERR_BIT_REMAP = 18;

  typedef enum logic [0:0] {
    KIND_GLOBAL = 1'b0,
    KIND_LOCAL  = 1'b1
  } layer_kind_e;

  typedef enum logic [0:0] {
    FMT_BF16 = 1'b0,
    FMT_FP8  = 1'b1
  } kv_fmt_e;

  // Register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_EPOCH = 16'h0010;
  localparam logic [15:0] REG_KV_BASE_LO = 16'h0014;
  localparam logic [15:0] REG_KV_BASE_HI = 16'h0018;
  localparam logic [15:0] REG_PAGE_CFG = 16'h001C;
  localparam logic [15:0] REG_NUM_LAYERS = 16'h0020;
  localparam logic [15:0] REG_POOL_LOCAL_SIZE = 16'h0024;
  localparam logic [15:0] REG_POOL_GLOBAL_SIZE = 16'h0028;
  localparam logic [15:0] REG_POOL_LOCAL_FREE = 16'h002C;
  localparam logic [15:0] REG_POOL_GLOBAL_FREE = 16'h0030;
  localparam logic [15:0] REG_POOL_LOCAL_COMMITTED = 16'h0034;
  localparam logic [15:0] REG_MAX_CHUNK = 16'h0038;
  localparam logic [15:0] REG_ERR_STATUS = 16'h0040;
  localparam logic [15:0] REG_ERR_ENABLE = 16'h0044;
  localparam logic [15:0] REG_ERR_LOG0 = 16'h0048;
  localparam logic [15:0] REG_ERR_LOG1 = 16'h004C;
  localparam logic [15:0] REG_RING_BASE = 16'h0100;
  localparam logic [15:0] REG_RING_STRIDE = 16'h0040;
  localparam logic [15:0] RING_SQ_BASE_LO = 16'h0000;
  localparam logic [15:0] RING_SQ_BASE_HI = 16'h0004;
  localparam logic [15:0] RING_SIZE = 16'h0008;
  localparam logic [15:0] RING_SQ_TAIL = 16'h000C;
  localparam logic [15:0] RING_SQ_HEAD = 16'h0010;
  localparam logic [15:0] RING_CQ_BASE_LO = 16'h0014;
  localparam logic [15:0] RING_CQ_BASE_HI = 16'h0018;
  localparam logic [15:0] RING_CQ_HEAD = 16'h001C;
  localparam logic [15:0] RING_CQ_TAIL = 16'h0020;
  localparam logic [15:0] RING_CTRL = 16'h0024;
  localparam logic [15:0] RING_STATUS = 16'h0028;
  localparam logic [15:0] REG_LAYER_BASE = 16'h1000;
  localparam logic [15:0] REG_LAYER_STRIDE = 16'h0010;
  localparam logic [15:0] LAYER_CFG = 16'h0000;
  localparam logic [15:0] LAYER_WINDOW = 16'h0004;
  localparam logic [15:0] LAYER_SM_SCALE = 16'h0008;
  localparam logic [15:0] REG_SCALE_BASE = 16'h2000;
  localparam logic [31:0] ID_VALUE = 32'h41524E42;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Block-table entry
  typedef struct packed {
    logic valid;
    logic [13:0] lpage_lo;
    logic [PAGE_ID_W-1:0] page;
  } bt_entry_t;

  // Local table header, entry 0 of a local table
  localparam int unsigned BT_RING_LEN_W = 11;

  typedef struct packed {
    logic valid;
    logic [3:0] reserved_hi;
    logic [BT_RING_LEN_W-1:0] ring_len;
    logic [2:0] reserved_lo;
    logic [1:0] newest_hi;
    logic [BT_RING_LEN_W-1:0] newest;
  } bt_header_t;

  // Pass of a job as the streams carry it: its number in the job and the last-pass flag
  typedef struct packed {
    logic [PASS_W-1:0] num;
    logic last;
  } pass_id_t;

  // Pass of a job from the pass generator. Row j = i*H + h is token i and query head h.
  // Lane k holds row row0 + k, at token offset tok0 + dtok[k] and query head head[k].
  typedef struct packed {
    logic [PASS_W-1:0] num;
    logic last;
    logic page_first;
    logic [QROW_W-1:0] row0;
    logic [LANE_ROWS_W-1:0] rows;
    logic [CHUNK_LEN_W-1:0] tok0;
    logic [POS_W-1:0] qa;
    logic [POS_W-1:0] qb;
    logic [PASS_HEADS-1:0][LANE_DTOK_W-1:0] dtok;
    logic [PASS_HEADS-1:0][KVH_W-1:0] head;
  } pass_t;

  // Lane positions and the layer's mask settings, carried to the softmax with each pass
  typedef struct packed {
    layer_kind_e kind;
    logic [6:0] sinks;
    logic [15:0] window;
    logic [POS_W-1:0] qa;
    logic [PASS_HEADS-1:0][LANE_DTOK_W-1:0] dtok;
  } lane_mask_t;

  // Tag of a job's table lookup, returned with its result
  typedef struct packed {
    logic pass;
    logic last;
    logic tail;
    logic [ROW_W-1:0] row_lo;
    logic [ROW_W-1:0] row_hi;
    logic [LPAGE_W-1:0] lpage;
  } bt_lookup_t;

  // Descriptor, 64 B little endian, so the last field is byte 0
  localparam int unsigned DESC_RESERVED_W = 112;

  typedef struct packed {
    logic [DESC_RESERVED_W-1:0] reserved;
    logic [15:0]  chunk;
    logic [63:0]  addr3;
    logic [63:0]  addr2;
    logic [63:0]  addr1;
    logic [63:0]  addr0;
    logic [31:0]  arg;
    logic [15:0]  seq2;
    logic [15:0]  seq;
    logic [31:0]  tag;
    logic [7:0]   kv_head;
    logic [7:0]   layer;
    logic [7:0]   num_heads;
    logic [7:0]   opcode;
  } desc_t;

  // Completion record, 32 B little endian
  typedef struct packed {
    logic [63:0] reserved;
    logic [15:0] pages_freed;
    logic [15:0] pages_new;
    logic [31:0] pages_read;
    logic [31:0] arg;
    logic [15:0] epoch;
    logic [15:0] seq;
    logic [31:0] tag;
    logic [7:0]  ring;
    logic [7:0]  flags;
    logic [7:0]  opcode;
    logic [7:0]  status;
  } cpl_rec_t;

  localparam int unsigned CPL_FLAG_PHASE = 0;

  // Layer table entry and the per-job configuration snapshot
  typedef struct packed {
    layer_kind_e kind;
    kv_fmt_e fmt;
    logic [4:0] kv_heads;
    logic [6:0] sinks;
    logic [15:0] window;
    logic [31:0] sm_scale;
  } layer_cfg_t;

  typedef struct packed {
    layer_kind_e kind;
    kv_fmt_e fmt;
    logic [4:0] kv_heads;
    logic [6:0] sinks;
    logic [15:0] window;
    logic [31:0] sm_scale;
    logic [31:0] k_scale;
    logic [31:0] v_scale;
  } snap_t;

  // Ring settings and state
  typedef struct packed {
    logic enable;
    logic reset_req;
    logic [3:0] weight;
    logic [3:0] size_log2;
    logic [ADDR_W-1:0] sq_base;
    logic [ADDR_W-1:0] cq_base;
    logic [RING_IDX_W-1:0] sq_tail;
    logic [RING_IDX_W-1:0] cq_head;
  } ring_cfg_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] sq_head;
    logic [RING_IDX_W-1:0] cq_tail;
    logic halted;
    logic [STATUS_W-1:0] halt_code;
  } ring_sts_t;

  // Global settings held by csr
  typedef struct packed {
    logic enable;
    logic [ADDR_W-1:0] kv_base;
    logic page_16k;
    logic [4:0] bt_table_log2;
    logic [6:0] num_layers;
    logic [PAGE_ID_W-1:0] local_size;
    logic [PAGE_ID_W-1:0] global_size;
  } glb_cfg_t;

  typedef struct packed {
    logic ready;
    logic init_busy;
    logic [PAGE_ID_W-1:0] local_free;
    logic [PAGE_ID_W-1:0] global_free;
    logic [PAGE_ID_W-1:0] local_committed;
    logic [PAGE_ID_W-1:0] local_size;
    logic [PAGE_ID_W-1:0] global_size;
    logic moved;
  } pool_sts_t;

  // Error event into the status register and the log
  typedef struct packed {
    logic [4:0] bit_index;
    logic [STATUS_W-1:0] code;
    logic [RING_W-1:0] ring;
    logic [SEQ_W-1:0] seq;
    logic [7:0] opcode;
    logic [31:0] info;
  } err_evt_t;

  // Snapshot look-up
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [KVH_W-1:0]   kv_head;
  } snap_req_t;

  typedef struct packed {
    logic  layer_ok;
    logic  head_ok;
    snap_t snap;
  } snap_rsp_t;

  // Pages a sequence needs in the active configuration, summed over its layers
  typedef struct packed {
    logic valid;
    logic [RES_W-1:0] ring_pages;
    logic [RES_W-1:0] global_heads;
    logic [RES_W-1:0] sink_heads;
    logic [RES_W-1:0] sink2_heads;
  } seq_need_t;

  // Commit handshake
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [7:0] opcode;
    logic [31:0] arg;
    logic any_open;
  } commit_req_t;

  // A window change that passes the check is held, unflipped, until cmd answers with a go
  typedef struct packed {
    logic [STATUS_W-1:0] status;
    logic [EPOCH_W-1:0] epoch;
    logic hold;
    logic [RES_W-1:0] grow_pages;
    logic [LAYERS_MAX-1:0] layers;
  } commit_rsp_t;

  typedef struct packed {logic flip;} commit_go_t;

  // Admission pages
  // Admission pages: the global-pool pages the job starts, in position order (new pages of a
  // global table, or sink pages of a local one), and the copy spare of a shared sequence
  typedef struct packed {
    logic [ADM_CNT_W-1:0] count;
    logic [ADM_NEW_MAX-1:0][PAGE_ID_W-1:0] pages;
    logic spare_valid;
    logic [PAGE_ID_W-1:0] spare;
  } adm_pages_t;

  // Job header broadcast at dispatch
  typedef struct packed {
    logic [JOB_W-1:0] slot;
    logic [RING_W-1:0] ring;
    logic [RING_IDX_W-1:0] ring_idx;
    logic [SEQ_W-1:0] seq;
    logic [LAYER_W-1:0] layer;
    logic [KVH_W-1:0] kv_head;
    logic [POS_W-1:0] pos;
    logic [HEADS_W-1:0] num_heads;
    logic [CHUNK_LEN_W-1:0] chunk;
    logic [EPOCH_W-1:0] epoch;
    snap_t snap;
    logic [ADDR_W-1:0] q_addr;
    logic [ADDR_W-1:0] k_addr;
    logic [ADDR_W-1:0] v_addr;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] bt_base;
    logic [31:0] tag;
    logic shared;
    adm_pages_t adm;
  } job_t;

  // Work for bt in dispatch order
  typedef enum logic [2:0] {
    BT_JOB   = 3'd0,
    BT_OPEN  = 3'd1,
    BT_CLOSE = 3'd2,
    BT_FORK  = 3'd3,
    BT_FLIP  = 3'd4
  } bt_op_e;

  typedef struct packed {
    bt_op_e op;
    job_t job;
    logic [31:0] arg;
    logic [SEQ_W-1:0] seq2;
    logic [ADDR_W-1:0] base2;
    logic [LAYERS_MAX-1:0] layers;
  } bt_req_t;

  // Block-table job as the lookup and emission sides see it
  typedef struct packed {
    logic [JOB_W-1:0]     slot;
    logic [SEQ_W-1:0]     seq;
    logic [LAYER_W-1:0]   layer;
    logic [KVH_W-1:0]     kv_head;
    logic [POS_W-1:0]     pos;
    logic [LPAGE_W-1:0]   last;
    logic                 append;
    logic                 two_pass;
    kv_fmt_e              fmt;
    logic                 tail_valid;
    logic [PAGE_ID_W-1:0] tail;
    logic                 local_job;
    logic                 sink;
    logic [6:0]           sinks;
    logic [15:0]          window;
    logic                 cow;
    logic                 spare_valid;
    logic [PAGE_ID_W-1:0] spare;
    logic [STATUS_W-1:0]  remap_status;
  } bt_job_t;

  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [SEQ_W-1:0] seq;
    logic [7:0] opcode;
    logic [STATUS_W-1:0] status;
    logic [15:0] pages;
    logic [RES_W-1:0] ring_pages;
    logic [RES_W-1:0] hold_drawn;
  } ctrl_done_t;

  // Page allocator
  typedef enum logic [2:0] {
    AL_ALLOC = 3'd0,
    AL_DECREF = 3'd1,
    AL_RELEASE_SHARED = 3'd2,
    AL_INCREF = 3'd3,
    AL_RESERVE = 3'd4,
    AL_UNRESERVE = 3'd5,
    AL_MOVE = 3'd6
  } alloc_op_e;

  typedef enum logic [0:0] {
    POOL_GLOBAL = 1'b0,
    POOL_LOCAL  = 1'b1
  } pool_e;

  typedef struct packed {
    alloc_op_e op;
    pool_e pool;
    logic [ADM_CNT_W-1:0] count;
    logic [PAGE_ID_W-1:0] page;
    logic [RES_W-1:0] amount;
    logic from_hold;
    logic [RES_W-1:0] hold_amount;
  } alloc_req_t;

  typedef struct packed {
    logic ok;
    logic released;
    logic [ADM_PAGES_MAX-1:0][PAGE_ID_W-1:0] pages;
  } alloc_rsp_t;

  // In-flight tracker
  typedef struct packed {logic [PAGE_ID_W-1:0] page;} hz_page_t;

  // A freed page and the pool it was allocated from
  typedef struct packed {
    pool_e pool;
    logic [PAGE_ID_W-1:0] page;
  } hz_free_t;

  // Append request and gate entry
  // An append writes rows row to row + rows - 1 of page from chunk tokens tok onwards
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [PAGE_ID_W-1:0] page;
    logic [ROW_W-1:0] row;
    logic [SEG_ROWS_W-1:0] rows;
    logic [CHUNK_LEN_W-1:0] tok;
    logic last;
    kv_fmt_e fmt;
    logic copy;
    logic [PAGE_ID_W-1:0] copy_src;
    logic [ROW_W-1:0] copy_rows;
    logic drop;
  } app_req_t;

  // A gate entry holds rows lo to row of its page: the appended row, and for a copy-on-write
  // also the copied rows below it (lo = 0) until the copy's writes have their responses
  typedef struct packed {
    logic valid;
    logic [PAGE_ID_W-1:0] page;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] lo;
  } gate_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [STATUS_W-1:0] status;
  } app_sts_t;

  // Block-table outcome of a job, once its entry writes are answered
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [STATUS_W-1:0] status;
    logic [31:0] pages_read;
    logic [15:0] pages_new;
    logic [15:0] pages_freed;
  } bt_sts_t;

  // FP32 reciprocal of an FP8 scale, significand normalized, exponent unbiased
  localparam int unsigned RECIP_EXP_W = 10;

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
    logic signed [RECIP_EXP_W-1:0] exp;
    logic [23:0] sig;
  } recip_t;

  // Copy-on-write reads through fch's arbiter
  typedef struct packed {
    logic [PAGE_ID_W-1:0] page;
    logic [3:0] chunk;
    logic [1:0] last_word;
  } copy_rd_t;

  typedef struct packed {
    logic [KV_DATA_W-1:0] data;
    logic last;
    logic err;
    logic [3:0] chunk;
  } copy_beat_t;

  // Page reference from bt to fch; a job's pass ends with an end marker
  typedef struct packed {
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic end_mark;
    logic [STATUS_W-1:0] status;
    logic [PAGE_ID_W-1:0] page;
    logic [LPAGE_W-1:0] lpage;
    logic [ROW_W-1:0] row_lo;
    logic [ROW_W-1:0] row_hi;
    kv_fmt_e fmt;
  } page_ref_t;

  // Landed staging slot from fch to compute
  typedef struct packed {
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic end_mark;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [POS_W-1:0] tok_base;
    logic [3:0] word_lo;
    logic [3:0] word_hi;
    logic [ROW_W-1:0] row_lo;
    logic [ROW_W-1:0] row_hi;
  } slot_t;

  // Staging store read port, data after STG_RD_LAT cycles
  localparam int unsigned STG_RD_LAT = 2;
  localparam int unsigned STG_ADDR_W = STG_W + 4;

  // Score stream
  typedef enum logic [1:0] {
    TK_TOKEN = 2'd0,
    TK_JOB_START = 2'd1,
    TK_END = 2'd2
  } tok_kind_e;

  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [ROW_W-1:0] row;
    logic live;
    logic slot_last;
    logic [3:0] heads;
    logic [31:0] sm_scale;
    logic [31:0] k_scale;
    lane_mask_t mask;
    logic [POS_W-1:0] key_pos;
    logic [PASS_HEADS-1:0][31:0] score;
  } score_t;

  // Probability stream; value of a head's accumulator is acc * 2**exp
  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [STG_W-1:0] stg;
    kv_fmt_e fmt;
    logic [ROW_W-1:0] row;
    logic skip;
    logic [PASS_HEADS-1:0] lane_skip;
    logic slot_last;
    logic [3:0] heads;
    logic [PASS_HEADS-1:0][7:0] rescale;
    logic [PASS_HEADS-1:0][31:0] prob;
  } prob_t;

  // Slot partial from smx to mrg
  typedef struct packed {
    tok_kind_e kind;
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic [STATUS_W-1:0] status;
    logic [PASS_HEADS-1:0] lane_empty;
    logic [PASS_HEADS-1:0][15:0] max;
    logic [PASS_HEADS-1:0][31:0] sum;
  } part_t;

  // Accumulator bank read by mrg
  localparam int unsigned ACC_W = 48;
  localparam int unsigned PV_RD_DIMS = 8;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    pass_id_t pass;
    logic bank;
    logic [STATUS_W-1:0] status;
  } pv_bank_t;

  typedef struct packed {
    logic bank;
    logic [2:0] head;
    logic [3:0] group;
  } pv_rd_req_t;

  typedef struct packed {
    logic signed [15:0] exp;
    logic [PV_RD_DIMS-1:0][ACC_W-1:0] acc;
    logic [PV_RD_DIMS-1:0][1:0] special;
  } pv_rd_rsp_t;

  // Infinite and NaN values seen in one dimension of V, as {negative, positive}; both mean NaN
  localparam logic [1:0] V_SPECIAL_NONE = 2'b00;
  localparam logic [1:0] V_SPECIAL_POS_INF = 2'b01;
  localparam logic [1:0] V_SPECIAL_NEG_INF = 2'b10;
  localparam logic [1:0] V_SPECIAL_NAN = 2'b11;

  localparam int unsigned PV_RD_LAT = 2;

  // Record requests that do not come from the job path
  typedef enum logic [1:0] {
    REC_IMMEDIATE = 2'd0,
    REC_CONTROL = 2'd1,
    REC_ACK = 2'd2
  } rec_kind_e;

  typedef struct packed {
    rec_kind_e kind;
    logic [JOB_W-1:0] job;
    logic has_job;
    cpl_rec_t rec;
  } rec_req_t;

  // Record written, reported after its B response
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic has_job;
    logic [JOB_W-1:0] job;
    logic [SEQ_W-1:0] seq;
    logic [7:0] opcode;
    logic [STATUS_W-1:0] status;
    logic rec_err;
  } cpl_done_t;

  // Sys client channels; the multiplexer adds IDs, size is always 16 B, bursts are INCR
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
  } sys_ax_t;

  typedef struct packed {
    logic [SYS_DATA_W-1:0] data;
    logic [SYS_STRB_W-1:0] strb;
    logic last;
  } sys_w_t;

  typedef struct packed {
    logic [SYS_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } sys_r_t;

  typedef struct packed {
    logic ar_valid;
    sys_ax_t ar;
    logic r_ready;
  } sys_rd_req_t;

  typedef struct packed {
    logic   ar_ready;
    logic   r_valid;
    sys_r_t r;
  } sys_rd_rsp_t;

  typedef struct packed {
    logic aw_valid;
    sys_ax_t aw;
    logic w_valid;
    sys_w_t w;
    logic b_ready;
  } sys_wr_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
  } sys_wr_rsp_t;

  // Full AXI4 channels
  typedef struct packed {
    logic [SYS_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } sys_axi_ax_t;

  typedef struct packed {
    logic [SYS_ID_W-1:0] id;
    logic [SYS_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } sys_axi_r_t;

  typedef struct packed {
    logic [SYS_ID_W-1:0] id;
    logic [1:0] resp;
  } sys_axi_b_t;

  typedef struct packed {
    logic aw_valid;
    sys_axi_ax_t aw;
    logic w_valid;
    sys_w_t w;
    logic b_ready;
    logic ar_valid;
    sys_axi_ax_t ar;
    logic r_ready;
  } sys_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    sys_axi_b_t b;
    logic ar_ready;
    logic r_valid;
    sys_axi_r_t r;
  } sys_axi_rsp_t;

  // KV port halves: fch owns reads, app owns writes
  typedef struct packed {
    logic [KV_ID_W-1:0] id;
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } kv_ax_t;

  typedef struct packed {
    logic [KV_DATA_W-1:0] data;
    logic [KV_STRB_W-1:0] strb;
    logic last;
  } kv_w_t;

  typedef struct packed {
    logic [KV_ID_W-1:0] id;
    logic [KV_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } kv_r_t;

  typedef struct packed {
    logic [KV_ID_W-1:0] id;
    logic [1:0] resp;
  } kv_b_t;

  typedef struct packed {
    logic   ar_valid;
    kv_ax_t ar;
    logic   r_ready;
  } kv_rd_req_t;

  typedef struct packed {
    logic  ar_ready;
    logic  r_valid;
    kv_r_t r;
  } kv_rd_rsp_t;

  typedef struct packed {
    logic   aw_valid;
    kv_ax_t aw;
    logic   w_valid;
    kv_w_t  w;
    logic   b_ready;
  } kv_wr_req_t;

  typedef struct packed {
    logic  aw_ready;
    logic  w_ready;
    logic  b_valid;
    kv_b_t b;
  } kv_wr_rsp_t;

  // Register bus
  typedef struct packed {
    logic aw_valid;
    logic [AXIL_ADDR_W-1:0] aw_addr;
    logic w_valid;
    logic [AXIL_DATA_W-1:0] w_data;
    logic [AXIL_DATA_W/8-1:0] w_strb;
    logic b_ready;
    logic ar_valid;
    logic [AXIL_ADDR_W-1:0] ar_addr;
    logic r_ready;
  } axil_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [AXIL_DATA_W-1:0] r_data;
    logic [1:0] r_resp;
  } axil_rsp_t;

  // Number formats and stream fields of the compute and merge units
  localparam int unsigned FP32_BITS = 32;
  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned FP32_MAN_W = 23;
  localparam int unsigned FP32_SIG_W = FP32_MAN_W + 1;
  localparam int FP32_BIAS = 127;
  localparam logic [FP32_BITS-1:0] FP32_QNAN = 32'h7FC0_0000;
  // Signed exponent of an FP32 result before packing, with room for overflow and underflow
  localparam int unsigned FP32_WIDE_EXP_W = 12;

  localparam int unsigned BF16_BITS = 16;
  localparam int unsigned BF16_EXP_W = 8;
  localparam int unsigned BF16_MAN_W = 7;
  localparam int unsigned BF16_SIG_W = BF16_MAN_W + 1;
  localparam int BF16_BIAS = 127;
  localparam logic [BF16_BITS-1:0] BF16_QNAN = 16'h7FC0;

  // FP8 values are E4M3
  localparam int unsigned FP8_BITS = 8;
  localparam int unsigned E4M3_EXP_W = 4;
  localparam int unsigned E4M3_MAN_W = 3;
  localparam int E4M3_BIAS = 7;

  typedef struct packed {
    logic sign;
    logic [FP32_EXP_W-1:0] exp;
    logic [FP32_MAN_W-1:0] man;
  } fp32_t;

  typedef struct packed {
    logic sign;
    logic [BF16_EXP_W-1:0] exp;
    logic [BF16_MAN_W-1:0] man;
  } bf16_t;

  typedef struct packed {
    logic sign;
    logic [E4M3_EXP_W-1:0] exp;
    logic [E4M3_MAN_W-1:0] man;
  } fp8_t;

  // Field widths of the score, probability, partial and accumulator streams
  localparam int unsigned TOK_HEADS_W = 4;
  localparam int unsigned PROB_RESCALE_W = 8;
  localparam int unsigned PART_MAX_W = 16;
  localparam int unsigned ACC_EXP_W = 16;
  localparam int unsigned V_SPECIAL_W = $bits(V_SPECIAL_NONE);

  // Record, error event and burst fields built by the merge unit
  localparam int unsigned ERR_INDEX_W = 5;
  localparam int unsigned SYS_LEN_W = 8;

endpackage
