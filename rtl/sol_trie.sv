// Path-compressed route trie of both route tables in one node store.
module sol_trie
  import sol_pkg::*;
  import sol_trie_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              cao_trie_cmd_valid,
    output logic              trie_cao_cmd_ready,
    input  trie_cmd_t         cao_trie_cmd,
    output logic              trie_cao_resp_valid,
    output trie_resp_t        trie_cao_resp,
    output logic              trie_cao_visit_valid,
    output trie_visit_t       trie_cao_visit,
    input  logic              cao_trie_edit_valid,
    input  trie_edit_t        cao_trie_edit,
    output logic              trie_cao_edit_take,
    input  logic              cao_trie_renumber_valid,
    input  renumber_t         cao_trie_renumber,
    input  route_pos_t  [1:0] cao_trie_renumber_limit,  // R4, R6: pool end before the pulse
    output logic              trie_cao_renumber_busy,
    output chain_len_t  [1:0] trie_cao_root_wt          // R4, R6: longest chain
);

  localparam int DEPTH_W = TRIE_DEPTH_W;
  localparam int NODE_COUNT_W = NODE_W + 1;
  localparam int KEY_BITS = TRIE_KEY_BITS;
  localparam int KEY_MSB = ROUTE_TRIE_W - 1;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [NODE_COUNT_W-1:0] node_count_t;

  trie_state_e state_q;

  // NODE STORE
  logic        ram_en;
  logic        ram_we;
  node_id_t    ram_addr;
  trie_node_t  ram_wdata;
  trie_node_t  ram_rdata;

  sol_ram_1p #(
      .DEPTH(NUM_NODES),
      .WIDTH($bits(trie_node_t))
  ) u_nodes (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // COMMAND
  typedef struct packed {
    trie_op_e   op;
    trie_walk_e walk;
    logic       table_r6;
    node_id_t   node;
    route_pos_t pos;
  } job_t;

  job_t                     cmd_q;
  logic                     cmd_accept;
  trie_key_t                key_q;
  trie_len_t                len_q;
  trie_key_t                key_mask_q;
  trie_key_t                key_bit_q;  // one-hot at bit len_q
  logic      [KEY_BITS-1:0] key_by_index_q;  // key bit i at index i, zero past the key

  assign trie_cao_cmd_ready = state_q == T_IDLE;
  assign cmd_accept = cao_trie_cmd_valid && trie_cao_cmd_ready;

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      cmd_q.op <= cao_trie_cmd.op;
      cmd_q.walk <= cao_trie_cmd.walk;
      cmd_q.table_r6 <= cao_trie_cmd.table_r6;
      cmd_q.node <= cao_trie_cmd.node;
      cmd_q.pos <= cao_trie_cmd.pos;
    end
  end

  // Key of the command, or of the target node
  logic      key_load;
  trie_key_t key_next;
  trie_len_t len_next;

  assign key_load = cmd_accept || state_q == T_TARGET_WAIT;
  assign key_next = cmd_accept ? cao_trie_cmd.key : ram_rdata.key;
  assign len_next = cmd_accept ? cao_trie_cmd.len : ram_rdata.len;

  always_ff @(posedge clk) begin
    if (key_load) begin
      key_q <= key_next;
      len_q <= len_next;
    end
  end

  // The masks are decoded from len_q in the first read of a descent, by
  // which time it holds the length of the command or of the target node.
  // That keeps cmd_accept off the decoders.
  always_ff @(posedge clk) begin
    if (state_q == T_READ) begin
      key_mask_q <= length_mask(len_q);
      key_bit_q  <= length_mask(len_q) ^ length_mask(len_q + 1'b1);
    end
  end

  // The branch bit is picked by the node length straight from the RAM, so
  // the key is kept in index order for a plain mux.
  function automatic logic [KEY_BITS-1:0] key_by_index(trie_key_t key);
    logic [KEY_BITS-1:0] bits;
    bits = '0;
    for (int index = 0; index < ROUTE_TRIE_W; index++) begin
      bits[index] = key[KEY_MSB-index];
    end
    return bits;
  endfunction

  always_ff @(posedge clk) begin
    if (key_load) begin
      key_by_index_q <= key_by_index(key_next);
    end
  end

  // ROOTS
  logic          [1:0] root_valid_q;
  node_id_t      [1:0] root_node_q;
  chain_len_t    [1:0] root_wt_q;
  logic                table_sel;
  logic                root_write;
  // verilator lint_off UNUSEDSIGNAL
  // The root takes only the node and the weight of the summary.
  trie_summary_t       walk_carry;  // summary the next level up takes
  // verilator lint_on UNUSEDSIGNAL

  assign table_sel = cmd_q.table_r6;
  assign root_write = state_q == T_ROOT;
  assign trie_cao_root_wt = root_wt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_valid_q <= '0;
      root_node_q  <= '0;
      root_wt_q    <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (cao_trie_renumber_valid && cao_trie_renumber.drop[index]) begin
          root_valid_q[index] <= 1'b0;
          root_node_q[index]  <= '0;
          root_wt_q[index]    <= '0;
        end else if (root_write && table_sel == 1'(index)) begin
          root_valid_q[index] <= walk_carry.valid;
          root_node_q[index]  <= walk_carry.node;
          root_wt_q[index]    <= walk_carry.valid ? walk_carry.wt : '0;
        end
      end
    end
  end

  // DESCENT
  // One level takes two cycles. The first registers the compare of the key
  // under both length masks and the branch bit, straight from the RAM. The
  // second decides and reads the child at once, so the RAM address comes
  // from registers through the child select only.
  node_id_t                       current_q;
  trie_node_t                     record_q;
  trie_key_t                      diff_q;
  logic                           branch_bit_q;
  logic                           shorter_q;  // node shorter than the key
  logic                           same_len_q;
  logic                           node_bit_q;  // node key bit at len_q (above place)
  logic                           match;
  logic                           next_valid;
  node_id_t                       next_node;
  depth_t                         depth_q;
  node_id_t      [TRIE_DEPTH-1:0] stack_node_q;
  logic          [TRIE_DEPTH-1:0] stack_dir_q;
  logic                           push;
  logic                           stop;
  trie_place_e                    place_q;
  logic                           split_q;
  trie_summary_t                  place_below;

  assign match = diff_q == '0;
  assign next_valid = record_q.child[branch_bit_q].valid;
  assign next_node = record_q.child[branch_bit_q].node;
  assign push = state_q == T_DECIDE;
  assign stop = !match || !shorter_q || !next_valid;

  always_ff @(posedge clk) begin
    if (state_q == T_COMPARE) begin
      record_q <= ram_rdata;
      diff_q <= (ram_rdata.key ^ key_q) & key_mask_q & length_mask(ram_rdata.len);
      branch_bit_q <= key_by_index_q[ram_rdata.len];
      shorter_q <= ram_rdata.len < len_q;
      same_len_q <= ram_rdata.len == len_q;
      node_bit_q <= |(ram_rdata.key & key_bit_q);
    end else if (state_q == T_NODE_WAIT || state_q == T_UP_WAIT) begin
      record_q <= ram_rdata;
    end
  end

  // Descent start: the root, and an empty stack
  logic descent_start;
  logic step;
  node_id_t root_node;

  assign descent_start = cmd_accept || state_q == T_TARGET_LOAD;
  assign step = push && !stop;
  assign root_node = cmd_accept ? root_node_q[cao_trie_cmd.table_r6] : root_node_q[table_sel];

  always_ff @(posedge clk) begin
    if (descent_start || step) begin
      current_q <= step ? next_node : root_node;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else if (descent_start || push) begin
      depth_q <= push ? depth_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      stack_node_q[depth_q] <= current_q;
      stack_dir_q[depth_q]  <= branch_bit_q;
    end
  end

  // Place of the key, decided at the last level
  trie_place_e place_next;

  always_comb begin
    place_next = place_q;
    if (descent_start || !match) begin
      place_next = PLACE_LEAF;
    end else if (same_len_q) begin
      place_next = PLACE_EXACT;
    end else if (!shorter_q) begin
      place_next = PLACE_ABOVE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q <= PLACE_LEAF;
      split_q <= 1'b0;
    end else if (descent_start || push) begin
      place_q <= place_next;
      split_q <= !descent_start && (split_q || !match);
    end
  end

  // Prefix ancestors, each as the descent passes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trie_cao_visit_valid <= 1'b0;
    end else begin
      trie_cao_visit_valid <= state_q == T_DECIDE && match && shorter_q && record_q.is_prefix;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == T_DECIDE) begin
      trie_cao_visit.node <= current_q;
      trie_cao_visit.pos  <= record_q.pos;
      trie_cao_visit.wt   <= own_summary(record_q.is_prefix, record_q.child).wt;
    end
  end

  // ALLOCATION
  // Free nodes form a list through their records, and the bump pointer
  // hands out nodes never used.
  logic              free_valid_q;
  node_id_t          free_head_q;
  node_id_t          bump_q;
  node_id_t          peek_node;
  logic              alloc_take;
  logic              free_push;  // the walk frees a node
  logic              scan_push;
  logic              list_push;
  node_id_t          free_node;
  node_id_t          scan_node;
  logic              scan_table_q;
  logic              scan_free_q;  // live node of a dropped table
  node_id_t          new_q_node_q;
  node_id_t          new_b_node_q;
  logic              alloc_link_valid_q;
  node_id_t          alloc_link_node_q;
  logic              alloc_second_q;  // the branch node of a split is being taken
  logic              walk_insert;
  logic              walk_delete;
  node_count_t [1:0] live_nodes_q;

  assign peek_node   = free_valid_q ? free_head_q : bump_q;
  assign alloc_take  = state_q == T_ALLOC_TAKE;
  assign walk_insert = cmd_q.op == TRIE_WALK && cmd_q.walk == WALK_INSERT;
  assign walk_delete = cmd_q.op == TRIE_WALK && cmd_q.walk == WALK_DELETE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_head_q  <= '0;
    end else if ((alloc_take && free_valid_q) || list_push) begin
      free_valid_q <= alloc_take ? alloc_link_valid_q : 1'b1;
      free_head_q  <= alloc_take ? alloc_link_node_q : free_node;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q <= '0;
    end else if (alloc_take && !free_valid_q) begin
      bump_q <= bump_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_take) begin
      if (alloc_second_q) begin
        new_b_node_q <= peek_node;
      end else begin
        new_q_node_q <= peek_node;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_second_q <= 1'b0;
    end else if (cmd_accept || alloc_take) begin
      alloc_second_q <= alloc_take;
    end
  end

  // WALK
  trie_descent_t descent;
  node_id_t      walk_up_node;
  node_id_t      walk_write_node;
  trie_node_t    walk_write_record;
  logic          walk_free;
  depth_t        walk_level;  // levels left to rewrite
  depth_t        walk_create_level;  // new nodes go in when walk_level reaches it
  logic          walk_create_pending;
  logic          walk_creating_branch;

  always_comb begin
    descent.place = place_q;
    descent.split = split_q;
    descent.key = key_q;
    descent.len = len_q;
    descent.key_by_index = key_by_index_q;
    descent.diff = diff_q;
    descent.node_bit = node_bit_q;
    descent.record = record_q;
    descent.stack_node = stack_node_q;
    descent.stack_dir = stack_dir_q;
    descent.depth = depth_q;
  end

  sol_trie_walk u_walk (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .trie_walk_state          (state_q),
      .trie_walk_table_r6       (table_sel),
      .trie_walk_insert         (walk_insert),
      .trie_walk_delete         (walk_delete),
      .trie_walk_pos            (cmd_q.pos),
      .trie_walk_descent        (descent),
      .trie_walk_free_valid     (free_valid_q),
      .trie_walk_free_head      (free_head_q),
      .trie_walk_new_q_node     (new_q_node_q),
      .trie_walk_new_b_node     (new_b_node_q),
      .cao_walk_edit_valid      (cao_trie_edit_valid),
      .cao_walk_edit            (cao_trie_edit),
      .walk_cao_edit_take       (trie_cao_edit_take),
      .walk_trie_carry          (walk_carry),
      .walk_trie_up_node        (walk_up_node),
      .walk_trie_write_node     (walk_write_node),
      .walk_trie_write_record   (walk_write_record),
      .walk_trie_free           (walk_free),
      .walk_trie_level          (walk_level),
      .walk_trie_create_level   (walk_create_level),
      .walk_trie_create_pending (walk_create_pending),
      .walk_trie_creating_branch(walk_creating_branch)
  );

  assign free_push = state_q == T_UP_WRITE && walk_free;
  assign list_push = free_push || scan_push;
  assign free_node = scan_push ? scan_node : walk_write_node;

  // LIVE NODES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_nodes_q <= '0;
    end else if (alloc_take != list_push) begin
      for (int index = 0; index < 2; index++) begin
        if ((scan_push ? scan_table_q : table_sel) == 1'(index)) begin
          live_nodes_q[index] <= alloc_take ? live_nodes_q[index] + 1'b1 : live_nodes_q[index] - 1'b1;
        end
      end
    end
  end

  // RENUMBER SCAN
  // Nodes are taken in pairs, both read and then both written, so the one
  // port spends two cycles per node and one record register suffices. Only
  // nodes below the bump pointer were ever written.
  renumber_t         scan_renumber_q;
  route_pos_t  [1:0] scan_limit_q;
  node_count_t       scan_node_q;  // even node of the pair
  node_id_t          scan_first;
  node_id_t          scan_second;
  logic              scan_second_used;
  logic              scan_read_valid;
  logic              scan_last;
  logic              scan_needed;
  logic              scan_load;
  logic              scan_write;
  trie_node_t        scan_record_q;
  logic              scan_change_q;
  trie_node_t        scan_record;
  logic              scan_change;
  logic              scan_free;
  trie_node_t        free_record;

  assign scan_first = node_id_t'(scan_node_q);
  assign scan_second = node_id_t'(scan_node_q) | node_id_t'(1);
  assign scan_second_used = (scan_node_q | node_count_t'(1)) < node_count_t'(bump_q);
  assign scan_last = scan_node_q + node_count_t'(2) >= node_count_t'(bump_q);
  assign scan_needed = ((cao_trie_renumber.en[0] || cao_trie_renumber.drop[0])
      && live_nodes_q[0] != '0) || ((cao_trie_renumber.en[1] || cao_trie_renumber.drop[1])
      && live_nodes_q[1] != '0);
  assign scan_load = state_q == T_SCAN_READ_SECOND || state_q == T_SCAN_WRITE_FIRST;
  assign scan_read_valid = state_q == T_SCAN_READ_SECOND || scan_second_used;
  assign scan_write = state_q == T_SCAN_WRITE_FIRST || state_q == T_SCAN_WRITE_SECOND;
  assign scan_node = (state_q == T_SCAN_WRITE_FIRST) ? scan_first : scan_second;
  assign scan_push = scan_write && scan_free_q;

  always_ff @(posedge clk) begin
    if (cao_trie_renumber_valid) begin
      scan_renumber_q <= cao_trie_renumber;
      scan_limit_q <= cao_trie_renumber_limit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_node_q <= '0;
    end else if (cao_trie_renumber_valid || state_q == T_SCAN_WRITE_SECOND) begin
      scan_node_q <= cao_trie_renumber_valid ? '0 : scan_node_q + node_count_t'(2);
    end
  end

  // A free node has no prefix and no second child, and is left alone.
  always_comb begin
    logic       table_r6;
    logic       live;
    logic       renumbered;
    route_pos_t shift;
    table_r6 = ram_rdata.table_r6;
    live = ram_rdata.is_prefix || ram_rdata.child[1].valid;
    renumbered = live && scan_renumber_q.en[table_r6];
    shift = bank_entries(table_r6);
    scan_record = ram_rdata;
    scan_change = 1'b0;
    scan_free = live && scan_renumber_q.drop[table_r6];
    if (renumbered && ram_rdata.is_prefix && ram_rdata.pos >= scan_limit_q[table_r6]) begin
      scan_record.pos = scan_renumber_q.grow[table_r6] ? ram_rdata.pos + shift
          : ram_rdata.pos - shift;
      scan_change = 1'b1;
    end
    for (int side = 0; side < 2; side++) begin
      if (renumbered && ram_rdata.child[side].valid
          && ram_rdata.child[side].hcld_pos >= scan_limit_q[table_r6]) begin
        scan_record.child[side].hcld_pos = scan_renumber_q.grow[table_r6]
            ? ram_rdata.child[side].hcld_pos + shift : ram_rdata.child[side].hcld_pos - shift;
        scan_change = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_load) begin
      scan_record_q <= scan_record;
      scan_table_q  <= ram_rdata.table_r6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_change_q <= 1'b0;
      scan_free_q   <= 1'b0;
    end else if (scan_load) begin
      scan_change_q <= scan_change && scan_read_valid;
      scan_free_q   <= scan_free && scan_read_valid;
    end
  end

  // A dropped node links to the list head of its own write cycle, which the
  // first node of the pair may have just taken.
  always_comb begin
    free_record = '0;
    free_record.child[0].valid = free_valid_q;
    free_record.child[0].node = free_head_q;
  end

  assign trie_cao_renumber_busy = state_q inside {T_SCAN_READ_FIRST, T_SCAN_READ_SECOND,
      T_SCAN_WRITE_FIRST, T_SCAN_WRITE_SECOND, T_SCAN_SKIP};

  // RAM PORT
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = current_q;
    ram_wdata = walk_write_record;
    case (state_q)
      T_TARGET_READ, T_NODE_READ: begin
        ram_en   = 1'b1;
        ram_addr = cmd_q.node;
      end
      T_READ:  ram_en = 1'b1;
      T_DECIDE: begin
        ram_en   = !stop;
        ram_addr = next_node;
      end
      T_ALLOC: begin
        ram_en   = free_valid_q;
        ram_addr = free_head_q;
      end
      T_UP_READ: begin
        ram_en   = 1'b1;
        ram_addr = walk_up_node;
      end
      T_UP_WRITE, T_NEW_WRITE: begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = walk_write_node;
      end
      T_SCAN_READ_FIRST: begin
        ram_en   = 1'b1;
        ram_addr = scan_first;
      end
      T_SCAN_READ_SECOND: begin
        ram_en   = scan_second_used;
        ram_addr = scan_second;
      end
      T_SCAN_WRITE_FIRST, T_SCAN_WRITE_SECOND: begin
        ram_en    = scan_change_q || scan_free_q;
        ram_we    = 1'b1;
        ram_addr  = scan_node;
        ram_wdata = scan_free_q ? free_record : scan_record_q;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state_q == T_ALLOC_WAIT) begin
      alloc_link_valid_q <= ram_rdata.child[0].valid;
      alloc_link_node_q  <= ram_rdata.child[0].node;
    end
  end

  // RESPONSE
  always_comb begin
    place_below = '0;
    if (place_q == PLACE_EXACT) begin
      place_below = own_summary(record_q.is_prefix, record_q.child);
    end else if (place_q == PLACE_ABOVE) begin
      place_below = export_summary(record_q.is_prefix, record_q.pos, record_q.child, current_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trie_cao_resp_valid <= 1'b0;
    end else begin
      trie_cao_resp_valid <= (state_q == T_RESPOND && cmd_q.op == TRIE_DESCEND)
          || state_q == T_NODE_RESPOND || (state_q == T_ROOT);
    end
  end

  // Descent answer, or the fields of one node
  trie_resp_t descent_resp;
  trie_resp_t node_resp;

  always_comb begin
    descent_resp.place = place_q;
    descent_resp.node = current_q;
    descent_resp.is_prefix = place_q == PLACE_EXACT && record_q.is_prefix;
    descent_resp.pos = record_q.pos;
    descent_resp.below = place_below;
    descent_resp.new_node = (place_q == PLACE_EXACT) ? current_q : peek_node;
    node_resp.place = PLACE_EXACT;
    node_resp.node = cmd_q.node;
    node_resp.is_prefix = record_q.is_prefix;
    node_resp.pos = record_q.pos;
    node_resp.below = own_summary(record_q.is_prefix, record_q.child);
    node_resp.new_node = cmd_q.node;
  end

  always_ff @(posedge clk) begin
    if (state_q == T_RESPOND || state_q == T_NODE_RESPOND) begin
      trie_cao_resp <= (state_q == T_RESPOND) ? descent_resp : node_resp;
    end
  end

  // STATE
  logic need_alloc;
  logic more_alloc;
  trie_state_e state_next;

  assign need_alloc = walk_insert && place_q != PLACE_EXACT;
  assign more_alloc = split_q && !alloc_second_q;

  always_comb begin
    state_next = state_q;
    case (state_q)
      T_IDLE: begin
        if (cao_trie_renumber_valid) begin
          state_next = scan_needed ? T_SCAN_READ_FIRST : T_SCAN_SKIP;
        end else if (cmd_accept) begin
          if (cao_trie_cmd.op == TRIE_READ) begin
            state_next = T_NODE_READ;
          end else if (cao_trie_cmd.by_node) begin
            state_next = T_TARGET_READ;
          end else begin
            state_next = root_valid_q[cao_trie_cmd.table_r6] ? T_READ : T_RESPOND;
          end
        end
      end
      T_TARGET_READ: state_next = T_TARGET_WAIT;
      T_TARGET_WAIT: state_next = T_TARGET_LOAD;
      T_TARGET_LOAD: state_next = root_valid_q[table_sel] ? T_READ : T_RESPOND;
      T_READ: state_next = T_COMPARE;
      T_COMPARE: state_next = T_DECIDE;
      T_DECIDE: state_next = stop ? T_RESPOND : T_COMPARE;
      T_RESPOND: begin
        if (cmd_q.op != TRIE_WALK) begin
          state_next = T_IDLE;
        end else if (walk_insert && split_q) begin
          state_next = T_SPLIT_CHUNK;
        end else begin
          state_next = need_alloc ? T_ALLOC : T_UP_NEXT;
        end
      end
      T_SPLIT_CHUNK: state_next = T_SPLIT_COUNT;
      T_SPLIT_COUNT: state_next = T_SPLIT_KEY;
      T_SPLIT_KEY: state_next = T_ALLOC;
      T_ALLOC: state_next = T_ALLOC_WAIT;
      T_ALLOC_WAIT: state_next = T_ALLOC_TAKE;
      T_ALLOC_TAKE: state_next = more_alloc ? T_ALLOC : T_UP_NEXT;
      T_UP_NEXT: begin
        if (walk_create_pending && walk_level == walk_create_level) begin
          state_next = T_NEW_Q;
        end else if (walk_level == '0) begin
          state_next = T_ROOT;
        end else begin
          state_next = T_UP_READ;
        end
      end
      T_UP_READ: state_next = T_UP_WAIT;
      T_UP_WAIT: state_next = T_UP_COMPUTE;
      T_UP_COMPUTE: state_next = T_UP_WRITE;
      T_UP_WRITE: state_next = T_UP_NEXT;
      T_NEW_Q, T_NEW_B: state_next = T_NEW_WRITE;
      T_NEW_WRITE: state_next = (split_q && !walk_creating_branch) ? T_NEW_B : T_UP_NEXT;
      T_NODE_READ: state_next = T_NODE_WAIT;
      T_NODE_WAIT: state_next = T_NODE_RESPOND;
      T_SCAN_READ_FIRST: state_next = T_SCAN_READ_SECOND;
      T_SCAN_READ_SECOND: state_next = T_SCAN_WRITE_FIRST;
      T_SCAN_WRITE_FIRST: state_next = T_SCAN_WRITE_SECOND;
      T_SCAN_WRITE_SECOND: state_next = scan_last ? T_IDLE : T_SCAN_READ_FIRST;
      default: state_next = T_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= T_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

endmodule
