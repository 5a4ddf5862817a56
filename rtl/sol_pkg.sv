// Shared types, sizes and encodings of Solstice-TCAM.
package sol_pkg;

  // CONFIGURATION
  // One build define picks the array size: SOL_CFG_LAYOUT (2 x 64),
  // SOL_CFG_COMPACT (16 x 32, a simulation build of the testbench only) or
  // SOL_CFG_PROOF (1 x 8 rows of 4 bits); the release size is the default.
`ifdef SOL_CFG_PROOF
  localparam int NUM_BANKS = 1;
  localparam int BANK_ROWS = 8;
  localparam int ROW_W = 4;
  // Route trie key of one VRF bit and four address bits, both families
  localparam int VRF_W = 1;
  localparam int V4_ADDR_W = 4;
  localparam int V6_ADDR_W = 4;
`elsif SOL_CFG_LAYOUT
  localparam int NUM_BANKS = 2;
  localparam int BANK_ROWS = 64;
  localparam int ROW_W = 80;
`elsif SOL_CFG_COMPACT
  localparam int NUM_BANKS = 16;
  localparam int BANK_ROWS = 32;
  localparam int ROW_W = 80;
`else
  localparam int NUM_BANKS = 16;
  localparam int BANK_ROWS = 256;
  localparam int ROW_W = 80;
`endif

  localparam int BANK_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;
  localparam int ROW_IDX_W = $clog2(BANK_ROWS);
  localparam int NUM_ROWS = NUM_BANKS * BANK_ROWS;
  localparam int MAX_GROUP = 4;  // rows of the widest entry

  // STREAM WIDTHS
  localparam int HDR_W = 256;
  localparam int HDR_BYTES = HDR_W / 8;
  localparam int PROFILE_W = 4;
  localparam int NUM_PROFILES = 1 << PROFILE_W;
  localparam int TAG_W = 16;
  localparam int PKT_LEN_W = 14;  // request packet length in bytes
  localparam int REQ_USER_W = PROFILE_W + TAG_W + PKT_LEN_W;
  localparam int RES_W = 64;
  localparam int CMD_W = 128;
  localparam int CPL_W = 128;
  localparam int SEQ_W = 32;
  localparam int CSR_ADDR_W = 16;

  // KEYS
  localparam int ROUTE_KEY_W = 2 * ROW_W;
  localparam int ACL_KEY_W = 4 * ROW_W;
  localparam int ACL_KEY_BYTES = 40;
`ifndef SOL_CFG_PROOF
  localparam int VRF_W = 12;
  localparam int V4_ADDR_W = 32;
  localparam int V6_ADDR_W = 128;
`endif
  localparam int L4_PORT_W = 16;
  localparam int NUM_RANGES = 16;  // comparators on each L4 port field
  localparam int BYTE_SEL_W = 6;
  localparam int HDR_OFFSET_W = $clog2(HDR_BYTES);

  // ACL key byte sources
  localparam logic [BYTE_SEL_W-1:0] BSEL_SRC_RANGE_HI = 6'd32;
  localparam logic [BYTE_SEL_W-1:0] BSEL_SRC_RANGE_LO = 6'd33;
  localparam logic [BYTE_SEL_W-1:0] BSEL_DST_RANGE_HI = 6'd34;
  localparam logic [BYTE_SEL_W-1:0] BSEL_DST_RANGE_LO = 6'd35;
  localparam logic [BYTE_SEL_W-1:0] BSEL_PROFILE = 6'd36;

  // RESULT DATA
  localparam int NEXT_HOP_W = 20;
  localparam int ACTION_W = 24;
  // Associated data of an entry: [35:24] counter id, [23:0] next hop
  // ([19:0]) or action
  localparam int AD_DATA_W = 24;
  localparam int CNT_ID_W = 12;
  localparam int AD_W = CNT_ID_W + AD_DATA_W;
  localparam int RES_USER_W = 2 * CNT_ID_W;  // route and ACL winners' counter ids
  localparam int AD_WORD_W = AD_W + 1;  // stored word, poison bit above the data
  localparam int AD_ECC_W = 7;  // Hamming 6 plus overall parity
  localparam int AD_CODE_W = AD_WORD_W + AD_ECC_W;
  localparam int OWNER_W = 13;
  localparam int RULE_ID_W = 12;
  localparam int NUM_CLASSES = 64;
  localparam int MOVE_CNT_W = 16;

  // PIPELINE
  // Register stages are numbered by the cycle after acceptance in which
  // they hold a lookup. The associated-data and hit-bit writes of a slot
  // operation trail its bank write by the search-to-read distance plus one.
  localparam int LOOKUP_LATENCY = 16;
  localparam int STG_BANK_KEY = 5;
  localparam int STG_MATCH = 6;
  localparam int STG_WINNER = 8;
  localparam int STG_AD_DATA = 9;
  localparam int STG_AD_FIXED = 10;
  localparam int STG_RESULT = 11;
  localparam int SEARCH_TO_AD_READ = STG_WINNER - STG_BANK_KEY;
  localparam int AD_WRITE_DELAY = SEARCH_TO_AD_READ + 1;

  // TABLES
  typedef enum logic [1:0] {
    TBL_R4 = 2'd0,
    TBL_R6 = 2'd1,
    TBL_A4 = 2'd2,
    TBL_A6 = 2'd3
  } table_e;
  localparam int NUM_TABLES = 4;

  typedef logic [BANK_W-1:0] bank_idx_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;
  typedef logic [SEQ_W-1:0] seq_t;
  // Sequence number of the first lookup after reset. A test build sets
  // SOL_SEQ_START to reach the 2^32 wrap in a short run; shipped builds start
  // at 0.
`ifdef SOL_SEQ_START
  localparam seq_t SEQ_START = seq_t'(`SOL_SEQ_START);
`else
  localparam seq_t SEQ_START = '0;
`endif
  typedef logic [ROW_W-1:0] row_bits_t;
  typedef logic [AD_W-1:0] ad_t;
  typedef logic [OWNER_W-1:0] owner_t;
  typedef logic [CNT_ID_W-1:0] cnt_id_t;

  function automatic cnt_id_t ad_cnt_id(ad_t ad);
    return ad[AD_W-1:AD_DATA_W];
  endfunction

  typedef struct packed {
    bank_idx_t bank;
    row_idx_t  row;
  } slot_t;

  // Rows per entry as a shift: R4 1, R6 and A4 2, A6 4
  function automatic logic [1:0] table_width_log2(table_e table_id);
    case (table_id)
      TBL_R4:  return 2'd0;
      TBL_R6:  return 2'd1;
      TBL_A4:  return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // BANK MAP
  // Rank is the bank's position in its table's order, 0 first.
  typedef struct packed {
    logic      assigned;
    table_e    table_id;
    bank_idx_t rank;
  } bank_map_entry_t;
  typedef bank_map_entry_t [NUM_BANKS-1:0] bank_map_t;

  // PROFILES AND RANGES
  typedef struct packed {
    logic                                     route_en;
    logic                                     route_v6;
    logic                                     acl_en;
    logic                                     acl_v6;
    logic [HDR_OFFSET_W-1:0]                  vrf_offset;
    logic [HDR_OFFSET_W-1:0]                  addr_offset;
    logic [HDR_OFFSET_W-1:0]                  src_port_offset;
    logic [HDR_OFFSET_W-1:0]                  dst_port_offset;
    logic [NEXT_HOP_W-1:0]                    default_next_hop;
    logic [ACTION_W-1:0]                      default_action;
    logic [ACL_KEY_BYTES-1:0][BYTE_SEL_W-1:0] acl_byte_sel;
  } profile_t;
  typedef profile_t [NUM_PROFILES-1:0] profile_table_t;

  typedef struct packed {
    logic [L4_PORT_W-1:0] hi;
    logic [L4_PORT_W-1:0] lo;
  } range_t;
  typedef range_t [2*NUM_RANGES-1:0] range_table_t;  // 0..15 source, 16..31 destination

  // LOOKUP PIPE
  typedef struct packed {
    logic                  valid;
    seq_t                  seq;
    logic [TAG_W-1:0]      tag;
    logic [PROFILE_W-1:0]  profile_id;
  } lookup_ctl_t;

  // Search input of one bank: lane j is compared by rows with row % 4 == j.
  typedef struct packed {
    logic                           en;
    logic [MAX_GROUP-1:0][ROW_W-1:0] lane;
  } bank_key_t;
  typedef bank_key_t [NUM_BANKS-1:0] bank_keys_t;

  typedef struct packed {
    logic  hit;
    slot_t slot;
  } winner_t;

  // Lookup fields that ride alongside the search to the result stage
  typedef struct packed {
    logic                  valid;
    seq_t                  seq;
    logic [TAG_W-1:0]      tag;
    logic                  route_en;
    table_e                route_table;
    logic                  acl_en;
    table_e                acl_table;
    logic [NEXT_HOP_W-1:0] default_next_hop;
    logic [ACTION_W-1:0]   default_action;
    logic [PKT_LEN_W-1:0]  pkt_len;
  } lookup_meta_t;

  // Result TDATA
  typedef struct packed {
    logic                  acl_error;
    logic                  route_error;
    logic                  acl_hit;
    logic                  route_hit;
    logic [ACTION_W-1:0]   action;
    logic [NEXT_HOP_W-1:0] next_hop;
    logic [TAG_W-1:0]      tag;
  } result_t;

  // BANK WRITE PORT
  // Group row 0 holds the most significant ROW_W bits of the entry's key.
  typedef struct packed {
    logic                            en;
    slot_t                           slot;       // aligned group base
    logic [1:0]                      width_log2;
    logic [MAX_GROUP-1:0]            valid;
    logic [MAX_GROUP-1:0][ROW_W-1:0] x;
    logic [MAX_GROUP-1:0][ROW_W-1:0] y;
    logic                            parity_invert;  // error injection
  } bank_write_t;

  typedef struct packed {
    logic      valid;
    logic      row_valid;
    row_bits_t x;
    row_bits_t y;
    logic      parity;
  } bank_read_t;

  // ASSOCIATED DATA WRITE (already delayed by AD_WRITE_DELAY)
  typedef struct packed {
    logic       en;
    slot_t      slot;
    ad_t        data;
    logic       poison;        // lost entry: data 0, reported as an error
    logic [1:0] inject_flips;  // error injection: code bits inverted, 0 to 2
  } ad_write_t;

  // HIT-BIT OPERATION (already delayed by AD_WRITE_DELAY)
  typedef enum logic [1:0] {
    HIT_NONE  = 2'd0,
    HIT_QUERY = 2'd1,  // report dst, clear it when clear is set
    HIT_MERGE = 2'd2,  // dst |= src, src cleared: source retired by a move
    HIT_CLEAR = 2'd3   // dst cleared: entry written or invalidated
  } hit_op_e;

  typedef struct packed {
    hit_op_e op;
    logic    clear;
    slot_t   dst;
    slot_t   src;
  } hit_op_t;

  // SLOT OPERATIONS
  typedef enum logic [3:0] {
    SOP_WRITE      = 4'd0,
    SOP_MOVE       = 4'd1,
    SOP_INVALIDATE = 4'd2,
    SOP_AD_WRITE   = 4'd3,
    SOP_REFRESH    = 4'd4,
    SOP_CHECK      = 4'd5,  // read and check a move source, writing back a corrected word
    SOP_HIT_QUERY  = 4'd6,
    SOP_SHADOW_FIX = 4'd7   // read, correct and write back one shadow quad
  } slot_op_e;

  typedef struct packed {
    slot_op_e                        op;
    slot_t                           dst;
    slot_t                           src;
    logic [1:0]                      width_log2;
    logic [MAX_GROUP-1:0]            valid;
    logic [MAX_GROUP-1:0][ROW_W-1:0] x;
    logic [MAX_GROUP-1:0][ROW_W-1:0] y;
    ad_t                             ad;
    owner_t                          owner;
    logic                            hit_clear;    // SOP_HIT_QUERY
    logic                            retire_moved; // dst held an entry now copied to moved_to
    slot_t                           moved_to;
    logic                            poison;       // SOP_REFRESH: poison the data if the shadow fails
  } slot_op_t;

  typedef enum logic [1:0] {
    SOP_OK         = 2'd0,
    SOP_SHADOW_ERR = 2'd1,
    SOP_SKIPPED    = 2'd2   // command-port operation behind a failed MOVE, nothing written
  } slot_status_e;

  typedef struct packed {
    slot_status_e status;
    logic         moved;    // a MOVE that wrote its destination
    seq_t         stamp;    // first lookup that sees the operation
    logic         hit;      // SOP_HIT_QUERY
    slot_t        err_slot; // SOP_SHADOW_ERR
    owner_t       owner;    // SOP_CHECK: owner of the checked source
  } slot_resp_t;

  // Bank move bookkeeping of one engine's two tables (index 0 R4 or A4,
  // 1 R6 or A6): stored positions from pool_end on move by one bank
  typedef struct packed {
    logic [1:0] drop;  // forget the table: entries out of the engine, no banks
    logic [1:0] en;
    logic [1:0] grow;  // 1: plus one bank of entries, 0: minus one
  } renumber_t;

  // Shadow word of one row
  typedef struct packed {
    owner_t    owner;
    ad_t       ad;
    logic      valid;
    row_bits_t x;
    row_bits_t y;
  } shadow_row_t;
  localparam int SHADOW_DATA_W = $bits(shadow_row_t);
  localparam int SHADOW_ECC_W = $clog2(SHADOW_DATA_W + $clog2(SHADOW_DATA_W + 1) + 1) + 1;
  localparam int SHADOW_CODE_W = SHADOW_DATA_W + SHADOW_ECC_W;

  // COMMANDS
  typedef enum logic [7:0] {
    OP_ROUTE_INSERT = 8'h01,
    OP_ROUTE_DELETE = 8'h02,
    OP_ACL_INSERT   = 8'h03,
    OP_ACL_DELETE   = 8'h04,
    OP_SLOT_WRITE   = 8'h05,
    OP_BANK_MOVE    = 8'h06,
    OP_TABLE_MODE   = 8'h07,
    OP_HIT_QUERY    = 8'h08
  } opcode_e;

  typedef enum logic [7:0] {
    ST_OK           = 8'h00,
    ST_TABLE_FULL   = 8'h01,
    ST_KEY_MISSING  = 8'h02,
    ST_MALFORMED    = 8'h03,
    ST_SHADOW_ERROR = 8'h04
  } status_e;

  localparam int MAX_CMD_BEATS = 7;
  localparam logic [2:0] BANK_DEST_NONE = 3'd4;

  // Completion TDATA
  typedef struct packed {
    logic [31:0]           detail;
    logic [14:0]           reserved;
    logic                  hit;
    logic [MOVE_CNT_W-1:0] moves;
    seq_t                  commit_seq;
    logic [TAG_W-1:0]      tag;
    status_e               status;
    opcode_e               opcode;
  } completion_t;

  // ENGINE INTERFACE
  // A format-checked command handed from sol_cmd to the engine of its table.
  // The entry is already encoded: group row 0 holds the key's top bits.
  localparam int CLASS_W = $clog2(NUM_CLASSES);
  localparam int PREFIX_LEN_W = 8;
  localparam int ROUTE_TRIE_W = VRF_W + V6_ADDR_W;  // VRF, then the address left aligned

  typedef struct packed {
    opcode_e                         opcode;
    table_e                          table_id;
    logic [CLASS_W-1:0]              acl_class;
    logic [RULE_ID_W-1:0]            rule_id;
    logic [PREFIX_LEN_W-1:0]         prefix_len;
    logic [ROUTE_TRIE_W-1:0]         route_key;
    ad_t                             ad;
    logic                            hit_clear;
    logic [MAX_GROUP-1:0][ROW_W-1:0] x;
    logic [MAX_GROUP-1:0][ROW_W-1:0] y;
  } engine_cmd_t;

  typedef struct packed {
    status_e               status;
    logic [31:0]           detail;
    seq_t                  commit_seq;
    logic [MOVE_CNT_W-1:0] moves;
    logic                  hit;
  } engine_result_t;

  // INTERRUPT CAUSES
  localparam int IRQ_AD_CORRECTED = 0;
  localparam int IRQ_AD_UNCORRECTABLE = 1;
  localparam int IRQ_SHADOW_ERROR = 2;
  localparam int IRQ_CMD_ERROR = 3;
  localparam int IRQ_PARITY = 4;
  localparam int IRQ_SHADOW_CORRECTED = 5;
  localparam int IRQ_CNT_UNCORRECTABLE = 6;
  localparam int NUM_IRQ = 7;

  // PER-ENTRY COUNTERS
  // One counter per id and kind. A build keeps one counter per row of its
  // array and takes the low bits of the 12-bit id.
  localparam int NUM_CNT_KINDS = 2;
  localparam int CNT_KIND_ROUTE = 0;
  localparam int CNT_KIND_ACL = 1;
  localparam int NUM_COUNTERS = NUM_ROWS;
  localparam int CNT_PKT_W = 40;
  localparam int CNT_BYTE_W = 56;
  // A lookup's counter updates leave the result unit at this stage.
  localparam int STG_STATS = STG_RESULT;

  // One lookup's updates at STG_STATS, one per kind
  typedef struct packed {
    logic                            valid;  // a lookup is at STG_STATS
    seq_t                            seq;
    logic [NUM_CNT_KINDS-1:0]        win;    // a winner with a trustworthy id
    cnt_id_t [NUM_CNT_KINDS-1:0]     id;
    logic [PKT_LEN_W-1:0]            len;
  } stats_upd_t;

  // Host access through the indirect counter registers
  typedef struct packed {
    logic    kind;        // CNT_KIND_ROUTE or CNT_KIND_ACL
    cnt_id_t id;
    logic    clear;       // read the counter and zero it at the boundary
    logic    clear_kind;  // zero every counter of the kind, no counts
  } stats_req_t;

  typedef struct packed {
    logic                  error;     // the read copy was uncorrectable
    seq_t                  boundary;  // first lookup not counted
    logic [CNT_PKT_W-1:0]  pkts;
    logic [CNT_BYTE_W-1:0] bytes;
  } stats_resp_t;

  // Error injection into the next write of the selected counter
  typedef struct packed {
    logic [1:0] flips;   // code bits to invert, 0 to 2
    logic [1:0] copies;  // bit 0 first copy, bit 1 second copy
    logic       kind;
    cnt_id_t    id;
  } stats_inject_t;

  // ROUTE ENGINE
  // The trie node store keeps two nodes per row, enough for the 2n - 1
  // nodes of n routes over both route tables.
  localparam int NUM_NODES = 2 * NUM_ROWS;
  localparam int NODE_W = $clog2(NUM_NODES);
  localparam int ROUTE_POS_W = $clog2(NUM_ROWS + 1);
  localparam int TRIE_LEN_W = $clog2(ROUTE_TRIE_W + 1);
  localparam int CHAIN_W = $clog2(V6_ADDR_W + 2);  // prefixes on one chain
  localparam int TRIE_DEPTH = ROUTE_TRIE_W + 1;  // nodes on one root path

  typedef logic [NODE_W-1:0] node_id_t;
  typedef logic [ROUTE_POS_W-1:0] route_pos_t;
  typedef logic [CHAIN_W-1:0] chain_len_t;
  typedef logic [ROUTE_TRIE_W-1:0] trie_key_t;
  typedef logic [TRIE_LEN_W-1:0] trie_len_t;

  // What a subtree shows its parent
  typedef struct packed {
    logic       valid;
    node_id_t   node;
    chain_len_t wt;
    node_id_t   wt_ptr;
    node_id_t   hcld_ptr;
    route_pos_t hcld_pos;
  } trie_summary_t;

  // A free node keeps the free list link in child 0.
  typedef struct packed {
    logic                table_r6;   // table of the walk that wrote the node
    trie_key_t           key;        // left aligned, zero past len
    trie_len_t           len;
    logic                is_prefix;
    route_pos_t          pos;
    trie_summary_t [1:0] child;
  } trie_node_t;

  typedef enum logic [1:0] {
    TRIE_DESCEND = 2'd0,  // prefix ancestors, then the place of the key
    TRIE_READ    = 2'd1,  // one node's own fields
    TRIE_WALK    = 2'd2   // bookkeeping: descend, then rewrite the path upwards
  } trie_op_e;

  typedef enum logic [1:0] {
    WALK_MOVES  = 2'd0,
    WALK_INSERT = 2'd1,
    WALK_DELETE = 2'd2
  } trie_walk_e;

  typedef struct packed {
    trie_op_e   op;
    trie_walk_e walk;
    logic       table_r6;
    logic       by_node;   // descend to the key of node, else to key
    node_id_t   node;
    trie_key_t  key;       // zero past len
    trie_len_t  len;
    route_pos_t pos;       // WALK_INSERT: position of the new route
  } trie_cmd_t;

  typedef enum logic [1:0] {
    PLACE_EXACT = 2'd0,  // a node holds the key
    PLACE_ABOVE = 2'd1,  // the key covers node, which becomes its child
    PLACE_LEAF  = 2'd2   // a new leaf, under a new branch node when node diverges
  } trie_place_e;

  // Answer to DESCEND and READ. below is the node's own summary (READ, exact
  // place) or what the covered node exports (above place).
  typedef struct packed {
    trie_place_e   place;
    node_id_t      node;
    logic          is_prefix;
    route_pos_t    pos;
    trie_summary_t below;
    node_id_t      new_node;   // node the key takes when inserted
  } trie_resp_t;

  // Prefix ancestor passed by a descent, root first
  typedef struct packed {
    node_id_t   node;
    route_pos_t pos;
    chain_len_t wt;
  } trie_visit_t;

  // New position of a node on a walk's path, deepest node first
  typedef struct packed {
    node_id_t   node;
    route_pos_t pos;
  } trie_edit_t;

  // RELEASE
  localparam int VERSION_MAJOR = 1;
  localparam int VERSION_MINOR = 1;

endpackage
