// Path-compressed route trie of both route tables in one node store.
module sol_trie
  import sol_pkg::*;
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
    input  logic        [1:0] cao_trie_table_reset,  // R4, R6
    output chain_len_t  [1:0] trie_cao_root_wt       // R4, R6: longest chain
);

  localparam int DEPTH_W = $clog2(TRIE_DEPTH + 1);
  localparam int KEY_MSB = ROUTE_TRIE_W - 1;
  localparam int CHUNK_W = 14;
  localparam int NUM_CHUNKS = (ROUTE_TRIE_W + CHUNK_W - 1) / CHUNK_W;
  localparam int CHUNK_IDX_W = $clog2(CHUNK_W);
  localparam int NODE_COUNT_W = NODE_W + 1;
  localparam int KEY_BITS = 1 << TRIE_LEN_W;

  typedef logic [DEPTH_W-1:0] depth_t;
  typedef logic [NODE_COUNT_W-1:0] node_count_t;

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
    T_ROOT
  } state_e;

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

  state_e     state_q;

  // NODE STORE
  logic       ram_en;
  logic       ram_we;
  node_id_t   ram_addr;
  trie_node_t ram_wdata;
  trie_node_t ram_rdata;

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

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      key_q <= cao_trie_cmd.key;
      len_q <= cao_trie_cmd.len;
    end else if (state_q == T_TARGET_WAIT) begin
      key_q <= ram_rdata.key;
      len_q <= ram_rdata.len;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      key_mask_q <= length_mask(cao_trie_cmd.len);
      key_bit_q  <= length_mask(cao_trie_cmd.len) ^ length_mask(cao_trie_cmd.len + 1'b1);
    end else if (state_q == T_TARGET_LOAD) begin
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
    if (cmd_accept) begin
      key_by_index_q <= key_by_index(cao_trie_cmd.key);
    end else if (state_q == T_TARGET_WAIT) begin
      key_by_index_q <= key_by_index(ram_rdata.key);
    end
  end

  // ROOTS
  logic          [1:0] root_valid_q;
  node_id_t      [1:0] root_node_q;
  chain_len_t    [1:0] root_wt_q;
  logic                table_sel;
  logic                root_write;
  trie_summary_t       up_carry_q;  // summary the next level up takes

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
        if (cao_trie_table_reset[index]) begin
          root_valid_q[index] <= 1'b0;
          root_node_q[index]  <= '0;
          root_wt_q[index]    <= '0;
        end else if (root_write && table_sel == 1'(index)) begin
          root_valid_q[index] <= up_carry_q.valid;
          root_node_q[index]  <= up_carry_q.node;
          root_wt_q[index]    <= up_carry_q.valid ? up_carry_q.wt : '0;
        end
      end
    end
  end

  // DESCENT
  // One level takes three cycles: read, compare the key under both length
  // masks with the branch bit picked, then decide and step to the child.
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

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      current_q <= root_node_q[cao_trie_cmd.table_r6];
    end else if (state_q == T_TARGET_LOAD) begin
      current_q <= root_node_q[table_sel];
    end else if (state_q == T_DECIDE && !stop) begin
      current_q <= next_node;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      depth_q <= '0;
    end else if (cmd_accept || state_q == T_TARGET_LOAD) begin
      depth_q <= '0;
    end else if (push) begin
      depth_q <= depth_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      stack_node_q[depth_q] <= current_q;
      stack_dir_q[depth_q]  <= branch_bit_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_q <= PLACE_LEAF;
      split_q <= 1'b0;
    end else if (cmd_accept || state_q == T_TARGET_LOAD) begin
      place_q <= PLACE_LEAF;
      split_q <= 1'b0;
    end else if (state_q == T_DECIDE) begin
      if (!match) begin
        place_q <= PLACE_LEAF;
        split_q <= 1'b1;
      end else if (same_len_q) begin
        place_q <= PLACE_EXACT;
      end else if (!shorter_q) begin
        place_q <= PLACE_ABOVE;
      end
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
  logic              free_push;
  node_id_t          free_node;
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
      bump_q       <= '0;
    end else if (alloc_take) begin
      if (free_valid_q) begin
        free_valid_q <= alloc_link_valid_q;
        free_head_q  <= alloc_link_node_q;
      end else begin
        bump_q <= bump_q + 1'b1;
      end
    end else if (free_push) begin
      free_valid_q <= 1'b1;
      free_head_q  <= free_node;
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
    end else if (cmd_accept) begin
      alloc_second_q <= 1'b0;
    end else if (alloc_take) begin
      alloc_second_q <= 1'b1;
    end
  end

  // SPLIT
  // The new branch node sits at the first bit where the key and the node
  // it passes differ, found per chunk and then across chunks.
  logic      [NUM_CHUNKS-1:0]                  chunk_any_q;
  logic      [NUM_CHUNKS-1:0][CHUNK_IDX_W-1:0] chunk_zeros_q;
  trie_len_t                                   split_len_q;
  trie_key_t                                   split_key_q;
  logic                                        split_bit_q;  // key bit under the new branch node

  always_ff @(posedge clk) begin
    if (state_q == T_SPLIT_CHUNK) begin
      for (int chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
        chunk_any_q[chunk]   <= 1'b0;
        chunk_zeros_q[chunk] <= '0;
        for (int bit_index = CHUNK_W - 1; bit_index >= 0; bit_index--) begin
          if (chunk * CHUNK_W + bit_index < ROUTE_TRIE_W
              && diff_q[KEY_MSB-(chunk*CHUNK_W+bit_index)]) begin
            chunk_any_q[chunk]   <= 1'b1;
            chunk_zeros_q[chunk] <= CHUNK_IDX_W'(bit_index);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == T_SPLIT_COUNT) begin
      split_len_q <= '0;
      for (int chunk = NUM_CHUNKS - 1; chunk >= 0; chunk--) begin
        if (chunk_any_q[chunk]) begin
          split_len_q <= TRIE_LEN_W'(chunk * CHUNK_W) + TRIE_LEN_W'(chunk_zeros_q[chunk]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == T_SPLIT_KEY) begin
      split_key_q <= key_q & length_mask(split_len_q);
      split_bit_q <= key_by_index_q[split_len_q];
    end
  end

  // WALK UP
  // Levels are rewritten from the bottom of the stack to the root. Each
  // level takes the summary of the level below, and a branch node left with
  // one child or none is spliced out.
  depth_t        level_q;  // levels left to rewrite
  depth_t        create_level_q;  // new nodes go in when level_q reaches it
  logic          create_pending_q;
  logic          creating_branch_q;
  logic          carry_valid_q;  // up_carry_q replaces the child on the path
  node_id_t      up_node_q;
  logic          up_dir_q;
  logic          up_bottom_q;
  trie_node_t    up_record;
  trie_node_t    write_record_q;
  node_id_t      write_node_q;
  logic          up_free;
  logic          up_splice;
  logic          up_edit;
  logic          free_q;
  trie_summary_t new_q_summary_q;
  trie_node_t    new_record;
  node_id_t      new_node;
  trie_summary_t up_only_child;

  assign up_edit = cao_trie_edit_valid && cao_trie_edit.node == up_node_q;
  assign trie_cao_edit_take = state_q == T_UP_COMPUTE && up_edit;

  always_comb begin
    up_record = record_q;
    if (carry_valid_q) begin
      up_record.child[up_dir_q] = up_carry_q;
    end
    if (up_bottom_q && walk_insert && place_q == PLACE_EXACT) begin
      up_record.is_prefix = 1'b1;
      up_record.pos = cmd_q.pos;
    end
    if (up_bottom_q && walk_delete) begin
      up_record.is_prefix = 1'b0;
      up_record.pos = '0;
    end
    if (up_edit) begin
      up_record.pos = cao_trie_edit.pos;
    end
  end

  assign up_free = !up_record.is_prefix && !up_record.child[0].valid && !up_record.child[1].valid;
  assign up_splice = !up_record.is_prefix && (up_record.child[0].valid != up_record.child[1].valid);
  assign up_only_child = up_record.child[0].valid ? up_record.child[0] : up_record.child[1];

  // New nodes: the route, then the branch node of a split
  always_comb begin
    new_record = '0;
    new_node   = new_q_node_q;
    if (state_q == T_NEW_B) begin
      new_node = new_b_node_q;
      new_record.key = split_key_q;
      new_record.len = split_len_q;
      new_record.child[split_bit_q] = new_q_summary_q;
      new_record.child[!split_bit_q] = up_carry_q;
    end else begin
      new_record.key = key_q;
      new_record.len = len_q;
      new_record.is_prefix = 1'b1;
      new_record.pos = cmd_q.pos;
      if (place_q == PLACE_ABOVE) begin
        new_record.child[node_bit_q] = up_carry_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == T_UP_NEXT) begin
      up_node_q <= stack_node_q[level_q-1'b1];
      up_dir_q <= stack_dir_q[level_q-1'b1];
      up_bottom_q <= level_q == depth_q;
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      T_UP_COMPUTE: begin
        write_node_q   <= up_node_q;
        write_record_q <= up_record;
        if (up_free || up_splice) begin
          write_record_q <= '0;
          write_record_q.child[0].valid <= free_valid_q;
          write_record_q.child[0].node <= free_head_q;
        end
      end
      T_NEW_Q, T_NEW_B: begin
        write_node_q   <= new_node;
        write_record_q <= new_record;
      end
      default: ;
    endcase
  end

  assign free_push = state_q == T_UP_WRITE && free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creating_branch_q <= 1'b0;
    end else if (state_q == T_NEW_Q) begin
      creating_branch_q <= 1'b0;
    end else if (state_q == T_NEW_B) begin
      creating_branch_q <= 1'b1;
    end
  end
  assign free_node = write_node_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= 1'b0;
    end else if (state_q == T_UP_COMPUTE) begin
      free_q <= up_free || up_splice;
    end else if (state_q == T_NEW_Q || state_q == T_NEW_B) begin
      free_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
      up_carry_q <= '0;
      new_q_summary_q <= '0;
    end else begin
      case (state_q)
        T_RESPOND: begin
          carry_valid_q <= 1'b0;
          up_carry_q <= '0;
        end
        T_UP_COMPUTE: begin
          carry_valid_q <= 1'b1;
          if (up_free) begin
            up_carry_q <= '0;
          end else if (up_splice) begin
            up_carry_q <= up_only_child;
          end else begin
            up_carry_q <=
                export_summary(up_record.is_prefix, up_record.pos, up_record.child, up_node_q);
          end
        end
        T_NEW_Q: begin
          carry_valid_q <= 1'b1;
          new_q_summary_q <= export_summary(
              new_record.is_prefix, new_record.pos, new_record.child, new_node
          );
          if (!split_q) begin
            up_carry_q <=
                export_summary(new_record.is_prefix, new_record.pos, new_record.child, new_node);
          end
        end
        T_NEW_B: begin
          up_carry_q <=
              export_summary(new_record.is_prefix, new_record.pos, new_record.child, new_node);
        end
        default: ;
      endcase
    end
  end

  // New nodes go in under the last level above the key: at once for a new
  // leaf, after the covered or diverging node otherwise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      create_level_q <= '0;
      create_pending_q <= 1'b0;
    end else begin
      case (state_q)
        T_RESPOND: begin
          level_q <= depth_q;
          create_pending_q <= walk_insert && place_q != PLACE_EXACT;
          create_level_q <= (place_q == PLACE_LEAF && !split_q) ? depth_q : depth_q - 1'b1;
        end
        T_UP_WRITE: level_q <= level_q - 1'b1;
        T_NEW_WRITE: begin
          if (!split_q || creating_branch_q) begin
            create_pending_q <= 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  // LIVE NODES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_nodes_q <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (cao_trie_table_reset[index]) begin
          live_nodes_q[index] <= '0;
        end else if (table_sel == 1'(index)) begin
          if (alloc_take && !free_push) begin
            live_nodes_q[index] <= live_nodes_q[index] + 1'b1;
          end else if (free_push && !alloc_take) begin
            live_nodes_q[index] <= live_nodes_q[index] - 1'b1;
          end
        end
      end
    end
  end

  // RAM PORT
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = current_q;
    ram_wdata = write_record_q;
    case (state_q)
      T_TARGET_READ, T_NODE_READ: begin
        ram_en   = 1'b1;
        ram_addr = cmd_q.node;
      end
      T_READ:  ram_en = 1'b1;
      T_ALLOC: begin
        ram_en   = free_valid_q;
        ram_addr = free_head_q;
      end
      T_UP_READ: begin
        ram_en   = 1'b1;
        ram_addr = up_node_q;
      end
      T_UP_WRITE, T_NEW_WRITE: begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = write_node_q;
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

  always_ff @(posedge clk) begin
    case (state_q)
      T_RESPOND: begin
        trie_cao_resp.place <= place_q;
        trie_cao_resp.node <= current_q;
        trie_cao_resp.is_prefix <= place_q == PLACE_EXACT && record_q.is_prefix;
        trie_cao_resp.pos <= record_q.pos;
        trie_cao_resp.below <= place_below;
        trie_cao_resp.new_node <= (place_q == PLACE_EXACT) ? current_q : peek_node;
      end
      T_NODE_RESPOND: begin
        trie_cao_resp.place <= PLACE_EXACT;
        trie_cao_resp.node <= cmd_q.node;
        trie_cao_resp.is_prefix <= record_q.is_prefix;
        trie_cao_resp.pos <= record_q.pos;
        trie_cao_resp.below <= own_summary(record_q.is_prefix, record_q.child);
        trie_cao_resp.new_node <= cmd_q.node;
      end
      default: ;
    endcase
  end

  // STATE
  logic   need_alloc;
  logic   more_alloc;
  state_e state_next;

  assign need_alloc = walk_insert && place_q != PLACE_EXACT;
  assign more_alloc = split_q && !alloc_second_q;

  always_comb begin
    state_next = state_q;
    case (state_q)
      T_IDLE: begin
        if (cmd_accept) begin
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
      T_DECIDE: state_next = stop ? T_RESPOND : T_READ;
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
        if (create_pending_q && level_q == create_level_q) begin
          state_next = T_NEW_Q;
        end else if (level_q == '0) begin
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
      T_NEW_WRITE: state_next = (split_q && !creating_branch_q) ? T_NEW_B : T_UP_NEXT;
      T_NODE_READ: state_next = T_NODE_WAIT;
      T_NODE_WAIT: state_next = T_NODE_RESPOND;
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
