// Utena-MEE shared types

package ume_pkg;

  // Bus widths
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 6;
  localparam int unsigned KEY_ID_W = 6;
  localparam int unsigned NUM_KEYS = 64;
  localparam int unsigned M_ID_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Line and page geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned LINE_OFS_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFS_W;
  localparam int unsigned BEATS_PER_LINE = LINE_BITS / DATA_W;
  localparam int unsigned PAGE_OFS_W = 12;
  localparam int unsigned PAGE_ADDR_W = ADDR_W - PAGE_OFS_W;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned LINE_IN_PAGE_W = 6;
  localparam int unsigned PAGE_IDX_W = 22;
  localparam int unsigned WIN_PAGES_W = PAGE_IDX_W + 1;
  localparam int unsigned WIN_LINE_W = PAGE_IDX_W + LINE_IN_PAGE_W;

  // Compressed counters: one counter line holds pages 2g and 2g+1
  localparam int unsigned PAGES_PER_CTR = 2;
  localparam int unsigned CTR_IDX_W = PAGE_IDX_W - 1;
  localparam int unsigned CTR_EXT_ENTRIES = 14;
  localparam int unsigned CTR_HIGH_W = 6;
  localparam int unsigned CTR_EXT_W = 1 + LINE_IN_PAGE_W + CTR_HIGH_W;

  // Cipher widths
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned KEY_W = 128;
  localparam int unsigned IV_W = 96;
  localparam int unsigned MAC_W = 64;
  localparam int unsigned MAJOR_W = 55;
  localparam int unsigned MINOR_W = 7;
  localparam int unsigned BLOCKS_PER_LINE = LINE_BITS / BLOCK_W;
  localparam int unsigned NUM_POWERS = 5;

  // Integrity tree
  localparam int unsigned TREE_ARITY = 8;
  localparam int unsigned TREE_DRAM_LEVELS = 5;
  localparam int unsigned TREE_LEVEL_W = 3;
  localparam int unsigned L6_NODES = 8;
  localparam int unsigned ROOT_ENTRIES = 8;
  localparam int unsigned NODE_IDX_W = CTR_IDX_W - 3;

  // Metadata layout, byte offsets from the metadata base
  localparam logic [ADDR_W-1:0] META_MAC_OFS = 40'h00_0000_0000;
  localparam logic [ADDR_W-1:0] META_CTR_OFS = 40'h00_8000_0000;
  localparam logic [ADDR_W-1:0] META_NODE_OFS = 40'h00_8800_0000;
  localparam int unsigned META_LEVEL_SHIFT = 24;
  localparam logic [ADDR_W-1:0] META_SPAN = 40'h00_8E00_0000;

  // Unit sizes, reduced for proofs and models
  localparam int unsigned RD_ENTRIES = 32;
  localparam int unsigned WR_ENTRIES = 16;
  localparam int unsigned CTR_SETS = 64;
  localparam int unsigned CTR_WAYS = 8;
  localparam int unsigned CTR_MSHRS = 16;
  localparam int unsigned MAC_SETS = 32;
  localparam int unsigned MAC_WAYS = 8;
  localparam int unsigned MAC_MSHRS = 8;
  localparam int unsigned NODE_SETS = 32;
  localparam int unsigned NODE_WAYS = 8;
  localparam int unsigned WALK_SLOTS = 8;
  localparam int unsigned AES_LANES = 3;
  localparam int unsigned AES_ROUNDS_PER_STAGE = 2;
  localparam int unsigned DN_RETRIES = 4;

  // Requester tags
  localparam int unsigned TRK_TAG_W = 6;
  localparam int unsigned JOB_W = 8;

  // Memory formats
  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [MAC_W-1:0] mac_t;
  typedef logic [MAJOR_W-1:0] major_t;
  typedef logic [MINOR_W-1:0] minor_t;
  typedef logic [KEY_ID_W-1:0] key_id_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [PAGE_IDX_W-1:0] page_idx_t;
  typedef logic [TREE_LEVEL_W-1:0] level_t;
  typedef logic [CTR_IDX_W-1:0] ctr_idx_t;
  typedef logic [CTR_HIGH_W-1:0] ctr_high_t;
  typedef logic [LINES_PER_PAGE-1:0][MINOR_W-1:0] page_minors_t;

  // Page entry of a counter line, bits 131:0 for page 2g and 263:132 for 2g+1
  typedef struct packed {
    logic [LINES_PER_PAGE-1:0] written;
    minor_t base;
    key_id_t key_id;
    major_t major;
  } ctr_page_t;

  // Extension entry, free while its high field is zero
  typedef struct packed {
    logic page;
    logic [LINE_IN_PAGE_W-1:0] line;
    ctr_high_t high;
  } ctr_ext_t;

  localparam int unsigned CTR_USED_W = PAGES_PER_CTR * $bits(
      ctr_page_t
  ) + CTR_EXT_ENTRIES * CTR_EXT_W;

  typedef struct packed {
    logic [LINE_BITS-CTR_USED_W-1:0] zero;
    ctr_ext_t [CTR_EXT_ENTRIES-1:0]  ext;
    ctr_page_t [PAGES_PER_CTR-1:0]   entry;
  } ctr_line_t;

  typedef struct packed {logic [TREE_ARITY-1:0][MAC_W-1:0] entry;} tree_node_t;

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_BASE_LO = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_BASE_HI = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_PAGES = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_META_BASE_LO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_META_BASE_HI = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_PAGE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_PAGES = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_INIT_CMD = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CLEAR = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ARB_SHARE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CHANNELS = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_BASE = 12'h080;
  localparam logic [31:0] ID_VALUE = 32'h554D_4501;

  // Statistics counters, one register each from REG_STAT_BASE
  typedef enum logic [4:0] {
    STAT_RD_LINES,
    STAT_WR_LINES,
    STAT_PASS_LINES,
    STAT_CTR_HITS,
    STAT_CTR_MISSES,
    STAT_MAC_HITS,
    STAT_MAC_MISSES,
    STAT_NODE_HITS,
    STAT_NODE_MISSES,
    STAT_META_RD_LINES,
    STAT_META_WR_LINES,
    STAT_REFUSED,
    STAT_DN_ERRORS,
    STAT_OVF_LIMIT,
    STAT_OVF_FULL,
    STAT_REBASES,
    STAT_UNEVEN,
    STAT_CH0_RD_LINES,
    STAT_CH0_WR_LINES,
    STAT_CH1_RD_LINES,
    STAT_CH1_WR_LINES,
    STAT_COUNT
  } stat_e;

  // Status bits of REG_STATUS
  typedef enum int unsigned {
    ST_TREE_VALID = 0,
    ST_LOCKED = 1,
    ST_INIT_BUSY = 2,
    ST_CLEAN = 3,
    ST_TREE_KEY_VALID = 4,
    ST_KEY_LOAD_BUSY = 5,
    ST_REENC_BUSY = 6,
    ST_QUIESCED = 7
  } status_bit_e;

  // Interrupt bits of REG_INT_STATUS
  typedef enum int unsigned {
    INT_INTEGRITY = 0,
    INT_DN_FATAL = 1,
    INT_INIT_DONE = 2,
    INT_KEY_REFUSED = 3,
    INT_REFUSED = 4
  } int_bit_e;

  // Error causes as logged
  typedef enum logic [3:0] {
    CAUSE_NONE = 4'd0,
    CAUSE_DATA_TAG = 4'd1,
    CAUSE_TREE_MAC = 4'd2,
    CAUSE_REENC_TAG = 4'd3,
    CAUSE_DN_FATAL = 4'd4
  } cause_e;

  // Refusal reasons decided in the front end or at the counter
  typedef enum logic [2:0] {
    REFUSE_NONE,
    REFUSE_LOCKED,
    REFUSE_NO_TREE,
    REFUSE_NO_KEY,
    REFUSE_KEY_MISMATCH,
    REFUSE_INIT,
    REFUSE_META,
    REFUSE_UNSUPPORTED
  } refuse_e;

  // AXI response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // Configuration from the register block
  typedef struct packed {
    logic [PAGE_ADDR_W-1:0] win_base;
    logic [WIN_PAGES_W-1:0] win_pages;
    logic [PAGE_ADDR_W-1:0] meta_base;
    logic [3:0] arb_data_weight;
    logic [3:0] arb_meta_weight;
    logic [4:0] arb_meta_credits;
  } cfg_t;

  // Error report into the tree top's log
  typedef struct packed {
    cause_e cause;
    level_t level;
    logic [ADDR_W-1:0] addr;
  } err_evt_t;

  // Tracker to counter cache
  typedef enum logic [0:0] {
    CTR_OP_READ,
    CTR_OP_INC
  } ctr_op_e;

  typedef struct packed {
    logic [TRK_TAG_W-1:0] tag;
    ctr_op_e op;
    page_idx_t page;
    logic [LINE_IN_PAGE_W-1:0] line;
    key_id_t key_id;
  } ctr_req_t;

  typedef enum logic [1:0] {
    CTR_ST_OK,
    CTR_ST_BUSY,
    CTR_ST_KEY_MISMATCH,
    CTR_ST_ERROR
  } ctr_status_e;

  typedef struct packed {
    logic [TRK_TAG_W-1:0] tag;
    ctr_status_e status;
    major_t major;
    major_t major_old;
    minor_t minor_old;
    minor_t minor_new;
    logic overflow;
  } ctr_rsp_t;

  // Tracker and re-encryption to MAC cache
  typedef enum logic [0:0] {
    MAC_SRC_TRACKER,
    MAC_SRC_REENC
  } mac_src_e;

  typedef struct packed {
    mac_src_e src;
    logic [TRK_TAG_W-1:0] tag;
    logic write;
    logic [WIN_LINE_W-1:0] line;
    mac_t mac;
  } mac_req_t;

  typedef struct packed {
    mac_src_e src;
    logic [TRK_TAG_W-1:0] tag;
    logic error;
    mac_t mac;
  } mac_rsp_t;

  // Key source for the AES pool and GHASH
  typedef struct packed {
    logic tree;
    key_id_t slot;
  } key_sel_t;

  // Clients of the AES pool, highest priority first
  typedef enum logic [2:0] {
    AES_CL_TRACKER = 3'd0,
    AES_CL_WALKER = 3'd1,
    AES_CL_REENC = 3'd2,
    AES_CL_INIT = 3'd3,
    AES_CL_KEYS = 3'd4
  } aes_client_e;

  localparam int unsigned AES_CLIENTS = 5;

  // A counter job encrypts {data[127:32], n} for each n in 1..5 whose
  // mask bit n-1 is set; a raw job encrypts data as one block
  typedef struct packed {
    logic [JOB_W-1:0] job;
    key_sel_t key;
    logic raw;
    logic [BLOCKS_PER_LINE:0] mask;
    block_t data;
  } aes_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic [2:0] counter;
    block_t result;
  } aes_rsp_t;

  // Clients of the GHASH unit
  typedef enum logic [1:0] {
    GH_CL_TRACKER = 2'd0,
    GH_CL_WALKER = 2'd1,
    GH_CL_REENC = 2'd2,
    GH_CL_INIT = 2'd3
  } gh_client_e;

  localparam int unsigned GH_CLIENTS = 4;

  typedef enum logic [0:0] {
    GH_MODE_LINE,
    GH_MODE_NODE
  } gh_mode_e;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    key_sel_t key;
    gh_mode_e mode;
    line_t data;
  } gh_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] job;
    block_t hash;
  } gh_rsp_t;

  // Counter cache to walker
  typedef enum logic [1:0] {
    WALK_VERIFY,
    WALK_UPDATE,
    WALK_FLUSH
  } walk_op_e;

  typedef struct packed {
    logic [JOB_W-1:0] tag;
    walk_op_e op;
    ctr_idx_t index;
    ctr_line_t block;
  } walk_req_t;

  typedef struct packed {
    logic [JOB_W-1:0] tag;
    walk_op_e op;
    logic fail;
    level_t level;
  } walk_rsp_t;

  // Initialization to walker: a finished child MAC to carry up the tree
  typedef struct packed {
    level_t level;
    ctr_idx_t index;
    mac_t mac;
  } init_walk_t;

  // Initialization to counter cache: rewrite one page entry of an edge line
  typedef struct packed {
    page_idx_t page;
    key_id_t key_id;
    major_t major;
  } ctr_edge_t;

  // Region of an initialization command, per tree level from 0 (counter
  // lines) to 6, with level 7 unused: the items wholly inside lie in [lo, hi)
  typedef struct packed {
    logic [7:0][WIN_PAGES_W-1:0] lo;
    logic [7:0][WIN_PAGES_W-1:0] hi;
  } init_span_t;

  // Walker to node cache
  typedef enum logic [1:0] {
    NODE_LOOKUP,
    NODE_WRITE,
    NODE_FILL,
    NODE_FLUSH
  } node_op_e;

  // Masters of the downstream arbiter
  typedef enum logic [1:0] {
    DN_DATA_RD,
    DN_DATA_WR,
    DN_META_RD,
    DN_META_WR
  } dn_class_e;

  typedef enum logic [2:0] {
    DN_SRC_TRACKER = 3'd0,
    DN_SRC_CTR = 3'd1,
    DN_SRC_MAC = 3'd2,
    DN_SRC_WALKER = 3'd3,
    DN_SRC_REENC = 3'd4,
    DN_SRC_INIT = 3'd5
  } dn_src_e;

  localparam int unsigned DN_SOURCES = 6;

  // Downstream channels and their setting, captured from the straps
  localparam int unsigned CHANNELS = 2;

  typedef struct packed {
    logic two;
    logic [1:0] granule;
  } chan_setting_t;

  // Channel of a line: a[G] ^ a[G+8] ^ a[G+16] for a granule of 2^G bytes, G = 7 + granule
  function automatic logic line_channel(input line_addr_t line_addr, input chan_setting_t setting);
    logic [2:0] bits;
    for (int k = 0; k < 3; k++) begin
      bits[k] = line_addr[k+1] ^ line_addr[k+9] ^ line_addr[k+17];
    end
    return setting.two && bits[setting.granule];
  endfunction

  // One request moves one whole line in two beats
  typedef struct packed {
    dn_class_e cls;
    logic [JOB_W-1:0] tag;
    line_addr_t line_addr;
    line_t data;
    logic [LINE_BYTES-1:0] strb;
  } dn_req_t;

  // Reads answer one beat at a time, writes once
  typedef struct packed {
    logic [JOB_W-1:0] tag;
    logic write;
    logic beat;
    logic [DATA_W-1:0] data;
    axi_resp_e resp;
  } dn_rsp_t;

  // Counter cache to re-encryption
  typedef struct packed {
    page_idx_t page;
    key_id_t key_id;
    major_t old_major;
    page_minors_t old_minor;
    major_t new_major;
  } reenc_req_t;

  // Front end to tracker, one line each
  typedef enum logic [1:0] {
    TRK_PROT,
    TRK_PASS,
    TRK_REFUSED
  } trk_cls_e;

  typedef struct packed {
    trk_cls_e cls;
    line_addr_t line_addr;
    page_idx_t page;
    logic [LINE_IN_PAGE_W-1:0] line;
    key_id_t key_id;
  } trk_alloc_t;

  // Counter copy of a tracker entry
  typedef enum logic [2:0] {
    TRK_CS_NONE,
    TRK_CS_QUEUED,
    TRK_CS_SENT,
    TRK_CS_RETRY,
    TRK_CS_RESENT,
    TRK_CS_OK,
    TRK_CS_FAIL
  } trk_ctr_state_e;

  // Addresses in the metadata layout
  function automatic logic [ADDR_W-1:0] page_base(input logic [PAGE_ADDR_W-1:0] page_addr);
    return {page_addr, {PAGE_OFS_W{1'b0}}};
  endfunction

  function automatic logic [ADDR_W-1:0] mac_line_addr(input logic [PAGE_ADDR_W-1:0] meta_base,
                                                      input logic [WIN_LINE_W-1:0] line);
    logic [ADDR_W-1:0] offset;
    offset = ADDR_W'(line >> 3) << LINE_OFS_W;
    return page_base(meta_base) + META_MAC_OFS + offset;
  endfunction

  function automatic logic [ADDR_W-1:0] ctr_line_addr(input logic [PAGE_ADDR_W-1:0] meta_base,
                                                      input ctr_idx_t index);
    logic [ADDR_W-1:0] offset;
    offset = ADDR_W'(index) << LINE_OFS_W;
    return page_base(meta_base) + META_CTR_OFS + offset;
  endfunction

  function automatic ctr_idx_t ctr_index(input page_idx_t page);
    return ctr_idx_t'(page >> 1);
  endfunction

  // Delta of line i of one page of a counter line: {high of its entry, written bit}
  function automatic minor_t ctr_delta(input ctr_line_t ctr, input logic page_sel,
                                       input logic [LINE_IN_PAGE_W-1:0] line);
    ctr_high_t high;
    high = '0;
    for (int j = 0; j < CTR_EXT_ENTRIES; j++) begin
      if ((ctr.ext[j].high != '0) && (ctr.ext[j].page == page_sel) && (ctr.ext[j].line == line)) begin
        high = ctr.ext[j].high;
      end
    end
    return {high, ctr.entry[page_sel].written[line]};
  endfunction

  function automatic minor_t ctr_minor(input ctr_line_t ctr, input logic page_sel,
                                       input logic [LINE_IN_PAGE_W-1:0] line);
    return ctr.entry[page_sel].base + ctr_delta(ctr, page_sel, line);
  endfunction

  // Level 1 to 6, index within the level
  function automatic logic [ADDR_W-1:0] node_addr(input logic [PAGE_ADDR_W-1:0] meta_base,
                                                  input level_t level,
                                                  input logic [NODE_IDX_W-1:0] index);
    logic [ADDR_W-1:0] offset;
    offset = (ADDR_W'(level - 1'b1) << META_LEVEL_SHIFT) + (ADDR_W'(index) << LINE_OFS_W);
    return page_base(meta_base) + META_NODE_OFS + offset;
  endfunction

  // Item wholly inside an initialization region
  function automatic logic span_inside(input init_span_t span, input level_t level,
                                       input page_idx_t index);
    return (WIN_PAGES_W'(index) >= span.lo[level]) && (WIN_PAGES_W'(index) < span.hi[level]);
  endfunction

  // GCM blocks are big-endian, AXI lines are little-endian by byte lane
  function automatic block_t line_block(input line_t line, input int unsigned index);
    block_t block;
    for (int b = 0; b < 16; b++) begin
      block[127-8*b-:8] = line[8*(16*index+b)+:8];
    end
    return block;
  endfunction

  function automatic line_t blocks_to_line(input logic [BLOCKS_PER_LINE-1:0][BLOCK_W-1:0] blocks);
    line_t line;
    for (int j = 0; j < BLOCKS_PER_LINE; j++) begin
      for (int b = 0; b < 16; b++) begin
        line[8*(16*j+b)+:8] = blocks[j][127-8*b-:8];
      end
    end
    return line;
  endfunction

  // Stored MACs keep the GCM byte order: first tag byte at the lowest address
  function automatic logic [63:0] mac_to_lanes(input mac_t mac);
    logic [63:0] lanes;
    for (int b = 0; b < 8; b++) begin
      lanes[8*b+:8] = mac[63-8*b-:8];
    end
    return lanes;
  endfunction

  function automatic mac_t lanes_to_mac(input logic [63:0] lanes);
    mac_t mac;
    for (int b = 0; b < 8; b++) begin
      mac[63-8*b-:8] = lanes[8*b+:8];
    end
    return mac;
  endfunction

endpackage
