// Controller states and node summaries of the route trie.
package sol_trie_pkg;

  import sol_pkg::*;

  localparam int TRIE_DEPTH_W = $clog2(TRIE_DEPTH + 1);
  localparam int TRIE_KEY_BITS = 1 << TRIE_LEN_W;

  typedef logic [TRIE_DEPTH_W-1:0] trie_depth_t;

  // Key and path of the last descent, which a walk rewrites
  typedef struct packed {
    trie_place_e               place;
    logic                      split;
    trie_key_t                 key;
    trie_len_t                 len;
    logic [TRIE_KEY_BITS-1:0]  key_by_index;
    trie_key_t                 diff;
    logic                      node_bit;
    trie_node_t                record;
    node_id_t [TRIE_DEPTH-1:0] stack_node;
    logic [TRIE_DEPTH-1:0]     stack_dir;
    trie_depth_t               depth;
  } trie_descent_t;

  typedef enum logic [4:0] {
    T_IDLE,
    T_TARGET_READ,
    T_TARGET_WAIT,
    T_TARGET_LOAD,
    T_READ,
    T_COMPARE,
    T_DECIDE,
    T_RESPOND,
    T_NODE_READ,
    T_NODE_WAIT,
    T_NODE_RESPOND,
    T_SPLIT_CHUNK,
    T_SPLIT_COUNT,
    T_SPLIT_KEY,
    T_ALLOC,
    T_ALLOC_WAIT,
    T_ALLOC_TAKE,
    T_UP_NEXT,
    T_UP_READ,
    T_UP_WAIT,
    T_UP_COMPUTE,
    T_UP_WRITE,
    T_NEW_Q,
    T_NEW_B,
    T_NEW_WRITE,
    T_ROOT,
    T_SCAN_READ_FIRST,
    T_SCAN_READ_SECOND,
    T_SCAN_WRITE_FIRST,
    T_SCAN_WRITE_SECOND,
    T_SCAN_SKIP
  } trie_state_e;

  // Leading key bits as a mask
  function automatic trie_key_t length_mask(trie_len_t len);
    return ~({ROUTE_TRIE_W{1'b1}} >> len);
  endfunction

  // The heavier child gives wt and wt_ptr (the left one on a tie), the
  // child with the larger hcld_pos gives hcld.
  function automatic trie_summary_t own_summary(logic is_prefix, trie_summary_t [1:0] child);
    trie_summary_t summary;
    logic heavy;
    logic high;
    heavy = !child[0].valid || (child[1].valid && child[1].wt > child[0].wt);
    high = !child[0].valid || (child[1].valid && child[1].hcld_pos > child[0].hcld_pos);
    summary = '0;
    summary.valid = child[0].valid || child[1].valid;
    summary.wt = chain_len_t'(is_prefix);
    if (child[heavy].valid) begin
      summary.wt = summary.wt + child[heavy].wt;
      summary.wt_ptr = child[heavy].wt_ptr;
    end
    if (child[high].valid) begin
      summary.hcld_ptr = child[high].hcld_ptr;
      summary.hcld_pos = child[high].hcld_pos;
    end
    return summary;
  endfunction

  // Entries in one bank of a route table
  function automatic route_pos_t bank_entries(logic table_r6);
    return table_r6 ? route_pos_t'(BANK_ROWS / 2) : route_pos_t'(BANK_ROWS);
  endfunction

  // A prefix node shows itself, a branch node its own fields.
  function automatic trie_summary_t export_summary(logic is_prefix, route_pos_t pos,
                                                   trie_summary_t [1:0] child, node_id_t id);
    trie_summary_t summary;
    summary = own_summary(is_prefix, child);
    summary.valid = 1'b1;
    summary.node = id;
    if (is_prefix) begin
      summary.wt_ptr   = id;
      summary.hcld_ptr = id;
      summary.hcld_pos = pos;
    end
    return summary;
  endfunction

endpackage
