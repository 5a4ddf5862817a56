// Split point and the bottom-up rewrite of the path after a walk.
module sol_trie_walk
  import sol_pkg::*;
  import sol_trie_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  trie_state_e   trie_walk_state,
    input  logic          trie_walk_table_r6,
    input  logic          trie_walk_insert,
    input  logic          trie_walk_delete,
    input  route_pos_t    trie_walk_pos,
    input  trie_descent_t trie_walk_descent,
    input  logic          trie_walk_free_valid,
    input  node_id_t      trie_walk_free_head,
    input  node_id_t      trie_walk_new_q_node,
    input  node_id_t      trie_walk_new_b_node,
    input  logic          cao_walk_edit_valid,
    input  trie_edit_t    cao_walk_edit,
    output logic          walk_cao_edit_take,
    output trie_summary_t walk_trie_carry,
    output node_id_t      walk_trie_up_node,
    output node_id_t      walk_trie_write_node,
    output trie_node_t    walk_trie_write_record,
    output logic          walk_trie_free,
    output trie_depth_t   walk_trie_level,
    output trie_depth_t   walk_trie_create_level,
    output logic          walk_trie_create_pending,
    output logic          walk_trie_creating_branch
);

  localparam int KEY_MSB = ROUTE_TRIE_W - 1;
  localparam int CHUNK_W = 14;
  localparam int NUM_CHUNKS = (ROUTE_TRIE_W + CHUNK_W - 1) / CHUNK_W;
  localparam int CHUNK_IDX_W = $clog2(CHUNK_W);

  // SPLIT
  // The new branch node sits at the first bit where the key and the node
  // it passes differ, found per chunk and then across chunks.
  logic      [NUM_CHUNKS-1:0]                  chunk_any_q;
  logic      [NUM_CHUNKS-1:0][CHUNK_IDX_W-1:0] chunk_zeros_q;
  trie_len_t                                   split_len_q;
  trie_key_t                                   split_key_q;
  logic                                        split_bit_q;  // key bit under the new branch node

  always_ff @(posedge clk) begin
    if (trie_walk_state == T_SPLIT_CHUNK) begin
      for (int chunk = 0; chunk < NUM_CHUNKS; chunk++) begin
        chunk_any_q[chunk]   <= 1'b0;
        chunk_zeros_q[chunk] <= '0;
        for (int bit_index = CHUNK_W - 1; bit_index >= 0; bit_index--) begin
          if (chunk * CHUNK_W + bit_index < ROUTE_TRIE_W
              && trie_walk_descent.diff[KEY_MSB-(chunk*CHUNK_W+bit_index)]) begin
            chunk_any_q[chunk]   <= 1'b1;
            chunk_zeros_q[chunk] <= CHUNK_IDX_W'(bit_index);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trie_walk_state == T_SPLIT_COUNT) begin
      split_len_q <= '0;
      for (int chunk = NUM_CHUNKS - 1; chunk >= 0; chunk--) begin
        if (chunk_any_q[chunk]) begin
          split_len_q <= TRIE_LEN_W'(chunk * CHUNK_W) + TRIE_LEN_W'(chunk_zeros_q[chunk]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (trie_walk_state == T_SPLIT_KEY) begin
      split_key_q <= trie_walk_descent.key & length_mask(split_len_q);
      split_bit_q <= trie_walk_descent.key_by_index[split_len_q];
    end
  end

  // WALK UP
  // Levels are rewritten from the bottom of the stack to the root. Each
  // level takes the summary of the level below, and a branch node left with
  // one child or none is spliced out.
  trie_depth_t   level_q;  // levels left to rewrite
  trie_depth_t   create_level_q;  // new nodes go in when level_q reaches it
  logic          create_pending_q;
  logic          creating_branch_q;
  logic          carry_valid_q;  // up_carry_q replaces the child on the path
  trie_summary_t up_carry_q;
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

  assign up_edit = cao_walk_edit_valid && cao_walk_edit.node == up_node_q;
  assign walk_cao_edit_take = trie_walk_state == T_UP_COMPUTE && up_edit;

  always_comb begin
    up_record = trie_walk_descent.record;
    up_record.table_r6 = trie_walk_table_r6;
    if (carry_valid_q) begin
      up_record.child[up_dir_q] = up_carry_q;
    end
    if (up_bottom_q && trie_walk_insert && trie_walk_descent.place == PLACE_EXACT) begin
      up_record.is_prefix = 1'b1;
      up_record.pos = trie_walk_pos;
    end
    if (up_bottom_q && trie_walk_delete) begin
      up_record.is_prefix = 1'b0;
      up_record.pos = '0;
    end
    if (up_edit) begin
      up_record.pos = cao_walk_edit.pos;
    end
  end

  assign up_free = !up_record.is_prefix && !up_record.child[0].valid && !up_record.child[1].valid;
  assign up_splice = !up_record.is_prefix && (up_record.child[0].valid != up_record.child[1].valid);
  assign up_only_child = up_record.child[0].valid ? up_record.child[0] : up_record.child[1];

  // New nodes: the route, then the branch node of a split
  always_comb begin
    new_record = '0;
    new_record.table_r6 = trie_walk_table_r6;
    new_node = trie_walk_new_q_node;
    if (trie_walk_state == T_NEW_B) begin
      new_node = trie_walk_new_b_node;
      new_record.key = split_key_q;
      new_record.len = split_len_q;
      new_record.child[split_bit_q] = new_q_summary_q;
      new_record.child[!split_bit_q] = up_carry_q;
    end else begin
      new_record.key = trie_walk_descent.key;
      new_record.len = trie_walk_descent.len;
      new_record.is_prefix = 1'b1;
      new_record.pos = trie_walk_pos;
      if (trie_walk_descent.place == PLACE_ABOVE) begin
        new_record.child[trie_walk_descent.node_bit] = up_carry_q;
      end
    end
  end

  // The stack entry one level up. The walk reads it only while level_q is
  // between 1 and the descent depth, and any other level reads as zero.
  trie_depth_t up_level;
  node_id_t    stack_node;
  logic        stack_dir;

  assign up_level = level_q - 1'b1;

  always_comb begin
    stack_node = '0;
    stack_dir  = 1'b0;
    for (int level = 0; level < TRIE_DEPTH; level++) begin
      stack_node = stack_node
          | (trie_walk_descent.stack_node[level] & {NODE_W{up_level == TRIE_DEPTH_W'(level)}});
      stack_dir = stack_dir
          | (trie_walk_descent.stack_dir[level] && up_level == TRIE_DEPTH_W'(level));
    end
  end

  always_ff @(posedge clk) begin
    if (trie_walk_state == T_UP_NEXT) begin
      up_node_q <= stack_node;
      up_dir_q <= stack_dir;
      up_bottom_q <= level_q == trie_walk_descent.depth;
    end
  end

  // Record to write: the rewritten level, a freed node's list link, or a new node
  logic       write_load;
  logic       write_new;
  trie_node_t free_record;

  assign write_new  = trie_walk_state == T_NEW_Q || trie_walk_state == T_NEW_B;
  assign write_load = trie_walk_state == T_UP_COMPUTE || write_new;

  always_comb begin
    free_record = '0;
    free_record.child[0].valid = trie_walk_free_valid;
    free_record.child[0].node = trie_walk_free_head;
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_node_q   <= write_new ? new_node : up_node_q;
      write_record_q <= write_new ? new_record : (up_free || up_splice) ? free_record : up_record;
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      creating_branch_q <= 1'b0;
    end else if (write_new) begin
      creating_branch_q <= trie_walk_state == T_NEW_B;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= 1'b0;
    end else if (write_load) begin
      free_q <= !write_new && (up_free || up_splice);
    end
  end

  // Summary carried up: cleared at the start, then each level's or new node's
  logic          carry_clear;
  logic          carry_load;
  trie_summary_t new_summary;
  trie_summary_t up_summary;

  assign carry_clear = trie_walk_state == T_RESPOND;
  assign carry_load = carry_clear || trie_walk_state == T_UP_COMPUTE || trie_walk_state == T_NEW_B
      || (trie_walk_state == T_NEW_Q && !trie_walk_descent.split);
  assign new_summary = export_summary(
      new_record.is_prefix, new_record.pos, new_record.child, new_node
  );

  always_comb begin
    up_summary = export_summary(up_record.is_prefix, up_record.pos, up_record.child, up_node_q);
    if (up_free) begin
      up_summary = '0;
    end else if (up_splice) begin
      up_summary = up_only_child;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
    end else if (carry_clear || trie_walk_state == T_UP_COMPUTE || trie_walk_state == T_NEW_Q) begin
      carry_valid_q <= !carry_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_carry_q <= '0;
    end else if (carry_load) begin
      up_carry_q <= carry_clear ? '0 : (trie_walk_state == T_UP_COMPUTE) ? up_summary : new_summary;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_q_summary_q <= '0;
    end else if (trie_walk_state == T_NEW_Q) begin
      new_q_summary_q <= new_summary;
    end
  end

  // New nodes go in under the last level above the key: at once for a new
  // leaf, after the covered or diverging node otherwise.
  logic walk_start;
  logic create_done;

  assign walk_start = trie_walk_state == T_RESPOND;
  assign create_done = trie_walk_state == T_NEW_WRITE
      && (!trie_walk_descent.split || creating_branch_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (walk_start || trie_walk_state == T_UP_WRITE) begin
      level_q <= walk_start ? trie_walk_descent.depth : level_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      create_level_q <= '0;
    end else if (walk_start) begin
      create_level_q <= (trie_walk_descent.place == PLACE_LEAF && !trie_walk_descent.split)
          ? trie_walk_descent.depth : trie_walk_descent.depth - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      create_pending_q <= 1'b0;
    end else if (walk_start || create_done) begin
      create_pending_q <= walk_start && trie_walk_insert && trie_walk_descent.place != PLACE_EXACT;
    end
  end

  assign walk_trie_carry = up_carry_q;
  assign walk_trie_up_node = up_node_q;
  assign walk_trie_write_node = write_node_q;
  assign walk_trie_write_record = write_record_q;
  assign walk_trie_free = free_q;
  assign walk_trie_level = level_q;
  assign walk_trie_create_level = create_level_q;
  assign walk_trie_create_pending = create_pending_q;
  assign walk_trie_creating_branch = creating_branch_q;

endmodule
