// Commit, shadow store, delayed writes and answers of the slot writer.
module sol_slot_writer_commit
  import sol_pkg::*;
(
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples rst_n in its disable iff clauses.
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                     issue_commit_read_en,
    input  slot_t                                    issue_commit_read_slot,
    input  logic        [          1:0]              issue_commit_read_width_log2,
    input  logic                                     issue_commit_op_valid,
    input  logic                                     issue_commit_op_engine,
    input  slot_op_t                                 issue_commit_op,
    input  logic                                     issue_commit_query_wait,
    input  bank_map_t                                bankmap_writer_map,
    output logic                                     commit_issue_read_blocked,
    output logic                                     commit_issue_query_done,
    output logic                                     commit_issue_query_skipped,
    output logic                                     writer_cmd_resp_valid,
    output slot_resp_t                               writer_cmd_resp,
    output logic                                     writer_cmd_squash,
    input  logic                                     cmd_writer_squash_clear,
    input  logic                                     keybld_writer_search_valid_q5,
    output seq_t                                     writer_cmd_search_seq,
    output bank_write_t                              writer_bank_write,
    output ad_write_t                                writer_adram_write,
    output hit_op_t                                  writer_csr_hit_op,
    input  logic                                     csr_writer_hit_bit,
    output logic        [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,
    output logic                                     writer_init_done,
    input  logic        [          1:0]              csr_writer_inject_ad,
    input  logic        [          1:0]              csr_writer_inject_shadow,
    input  logic                                     csr_writer_inject_parity,
    output logic        [          2:0]              writer_csr_inject_used,
    output logic                                     writer_csr_shadow_err,
    output slot_t                                    writer_csr_shadow_err_slot,
    output logic                                     writer_csr_shadow_fixed
);


  localparam int NUM_QUADS = NUM_ROWS / MAX_GROUP;
  localparam int QUAD_W = (NUM_QUADS > 1) ? $clog2(NUM_QUADS) : 1;
  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int QUAD_ROW_W = ROW_IDX_W - LANE_W;  // quads in one bank
  localparam logic [QUAD_W-1:0] LAST_QUAD = QUAD_W'(NUM_QUADS - 1);
  localparam int COUNT_W = ROW_IDX_W + 1;
  localparam int WORD_PARTS = 3;  // owner with ad and valid, key x, key y
  localparam int PART_OWNER = 0;
  localparam int PART_X = 1;
  localparam int PART_Y = 2;
  localparam int ROTATE_COPIES = 3;


  typedef struct packed {
    logic     engine;  // issued by the engine port, so it is answered
    slot_op_t op;
  } stage_op_t;

  function automatic logic [MAX_GROUP-1:0] group_mask(logic [1:0] width_log2);
    case (width_log2)
      2'd0:    return 4'b0001;
      2'd1:    return 4'b0011;
      default: return 4'b1111;
    endcase
  endfunction

  function automatic logic [QUAD_W-1:0] quad_of(slot_t slot);
    return QUAD_W'({slot.bank, slot.row[ROW_IDX_W-1:LANE_W]});
  endfunction

  function automatic logic [MAX_GROUP-1:0] lanes_of(logic [LANE_W-1:0] lane,
                                                    logic [1:0] width_log2);
    return group_mask(width_log2) << lane;
  endfunction

  function automatic logic [2:0] ones(logic [MAX_GROUP-1:0] bits);
    logic [2:0] total;
    total = '0;
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      total = total + 3'(bits[lane]);
    end
    return total;
  endfunction

  function automatic logic reads_shadow(slot_op_e op);
    return op inside {SOP_MOVE, SOP_REFRESH, SOP_CHECK, SOP_SHADOW_FIX};
  endfunction

  function automatic logic writes_bank(slot_op_e op);
    return op inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_REFRESH};
  endfunction

  // Every operation but HIT_QUERY can write the shadow words of its
  // destination group when it commits.
  function automatic logic write_pending(logic valid, slot_op_e op, slot_t dst,
                                         logic [1:0] width_log2, slot_t slot,
                                         logic [MAX_GROUP-1:0] lanes);
    return valid && op != SOP_HIT_QUERY && quad_of(dst) == quad_of(slot) &&
        (lanes_of(dst.row[LANE_W-1:0], width_log2) & lanes) != '0;
  endfunction

  // INITIALIZATION
  // One aligned quad of every bank row and shadow word per cycle.
  logic init_active_q;
  logic [QUAD_W-1:0] init_quad_q;
  slot_t init_slot;

  if (QUAD_W > QUAD_ROW_W) begin : g_init_bank
    assign init_slot.bank = bank_idx_t'(init_quad_q[QUAD_W-1:QUAD_ROW_W]);
  end else begin : g_init_one_bank
    assign init_slot.bank = '0;
  end
  assign init_slot.row = {init_quad_q[QUAD_ROW_W-1:0], LANE_W'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_active_q <= 1'b1;
      init_quad_q <= '0;
      writer_init_done <= 1'b0;
    end else if (init_active_q) begin
      init_quad_q <= init_quad_q + 1'b1;
      if (init_quad_q == LAST_QUAD) begin
        init_active_q <= 1'b0;
        writer_init_done <= 1'b1;
      end
    end
  end

  // PIPE
  // RAM word, decode (SECDED) and commit, in step with the shadow store's
  // own read registers.
  logic data_valid_q;
  logic decode_valid_q;
  logic commit_valid_q;
  stage_op_t data_q;
  stage_op_t decode_q;
  stage_op_t commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q   <= 1'b0;
      decode_valid_q <= 1'b0;
      commit_valid_q <= 1'b0;
    end else begin
      data_valid_q   <= issue_commit_op_valid;
      decode_valid_q <= data_valid_q;
      commit_valid_q <= decode_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_commit_op_valid) begin
      data_q.engine <= issue_commit_op_engine;
      data_q.op <= issue_commit_op;
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      decode_q <= data_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid_q) begin
      commit_q <= decode_q;
    end
  end

  // READ HAZARD
  // A read waits while an older operation up to the commit can still write
  // its words, and while the shadow store's write stage holds the one-port
  // RAMs. The busy bit mirrors the stage's valid bit, so the read enable
  // starts at a flop rather than at the commit decode.
  logic [MAX_GROUP-1:0] read_lanes;
  logic data_pending;
  logic decode_pending;
  logic commit_pending;
  logic do_shadow;
  logic shadow_write_request;
  logic shadow_write_busy_q;  // the write stage writes the RAMs this cycle

  assign read_lanes = lanes_of(
      issue_commit_read_slot.row[LANE_W-1:0], issue_commit_read_width_log2
  );
  assign data_pending = write_pending(
      data_valid_q,
      data_q.op.op,
      data_q.op.dst,
      data_q.op.width_log2,
      issue_commit_read_slot,
      read_lanes
  );
  assign decode_pending = write_pending(
      decode_valid_q,
      decode_q.op.op,
      decode_q.op.dst,
      decode_q.op.width_log2,
      issue_commit_read_slot,
      read_lanes
  );
  assign commit_pending = write_pending(
      commit_valid_q,
      commit_q.op.op,
      commit_q.op.dst,
      commit_q.op.width_log2,
      issue_commit_read_slot,
      read_lanes
  );
  assign commit_issue_read_blocked = shadow_write_busy_q || data_pending || decode_pending ||
      commit_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_write_busy_q <= 1'b0;
    end else begin
      shadow_write_busy_q <= shadow_write_request;
    end
  end

  // COMMIT STAGE
  slot_op_t commit_op;
  logic commit;
  logic op_is_write;
  logic op_is_move;
  logic op_is_invalidate;
  logic op_is_ad_write;
  logic op_is_refresh;
  logic op_is_check;
  logic op_is_query;
  logic op_is_fix;
  logic op_reads_shadow;
  slot_t error_slot;
  shadow_row_t [MAX_GROUP-1:0] shadow_rows;
  logic [MAX_GROUP-1:0] shadow_single;
  logic [MAX_GROUP-1:0] shadow_double;
  logic read_failed;
  logic [LANE_W-1:0] first_failed_row;

  assign commit_op = commit_q.op;
  assign commit = commit_valid_q;
  assign op_is_write = commit_op.op == SOP_WRITE;
  assign op_is_move = commit_op.op == SOP_MOVE;
  assign op_is_invalidate = commit_op.op == SOP_INVALIDATE;
  assign op_is_ad_write = commit_op.op == SOP_AD_WRITE;
  assign op_is_refresh = commit_op.op == SOP_REFRESH;
  assign op_is_check = commit_op.op == SOP_CHECK;
  assign op_is_query = commit_op.op == SOP_HIT_QUERY;
  assign op_is_fix = commit_op.op == SOP_SHADOW_FIX;
  assign op_reads_shadow = reads_shadow(commit_op.op);
  assign read_failed = shadow_double != '0;

  // SQUASH
  // After a command-port MOVE fails on its source, every later command-port
  // operation is skipped until the clear pulse, including those already in
  // the pipe, because the rest of a move chain would overwrite that source.
  // The skip is registered on entry to the commit stage, so it gates the
  // write enables with one gate and stays off the shadow write data.
  logic query_done;
  logic query_skipped;
  logic squash_set;
  logic squash_next;
  logic commit_skip_q;  // the operation in commit is skipped
  logic commit_live;  // the operation in commit may write

  assign squash_set = commit && commit_q.engine && op_is_move && read_failed && !commit_skip_q;
  assign squash_next = squash_set || (writer_cmd_squash && !cmd_writer_squash_clear);
  assign commit_live = commit && !commit_skip_q;
  assign query_skipped = commit && commit_skip_q && op_is_query;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_cmd_squash <= 1'b0;
    end else if (squash_set || cmd_writer_squash_clear) begin
      writer_cmd_squash <= squash_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_skip_q <= 1'b0;
    end else if (decode_valid_q) begin
      commit_skip_q <= decode_q.engine && squash_next;
    end
  end

  always_comb begin
    first_failed_row = '0;
    for (int row = MAX_GROUP - 1; row >= 0; row--) begin
      if (shadow_double[row]) first_failed_row = LANE_W'(row);
    end
    error_slot = commit_op.src;
    error_slot.row[LANE_W-1:0] = commit_op.src.row[LANE_W-1:0] | first_failed_row;
  end

  // VALID MIRROR
  // The valid bits of every quad are kept beside the shadow store, so the
  // valid counts need no second shadow read of the destination. The decode
  // stage reads its quad, and the RAM hands it the word that the commit
  // stage writes in the same cycle.
  logic mirror_read_en;
  logic mirror_write_en;
  logic [MAX_GROUP-1:0] mirror_valid;  // destination quad before the commit
  logic [MAX_GROUP-1:0] mirror_wdata;
  logic [MAX_GROUP-1:0] merged_valid;
  logic [MAX_GROUP-1:0] dst_lanes;

  assign mirror_read_en = decode_valid_q && writes_bank(decode_q.op.op);

  // COMMIT
  logic do_bank;
  logic do_ad;
  logic do_hit;
  logic do_write_back;
  logic do_fixed;
  logic shadow_find;  // the read found an uncorrectable word
  logic ad_poison;  // a refresh that meets a lost group
  slot_t dst_base;
  logic [MAX_GROUP-1:0] op_group;
  logic [MAX_GROUP-1:0] write_row_en;  // group rows whose shadow words are written
  logic [MAX_GROUP-1:0] shadow_lanes;
  shadow_row_t [MAX_GROUP-1:0] write_rows;
  bank_write_t bank_next;
  bank_write_t bank_init;
  ad_write_t ad_next;
  hit_op_t hit_next;

  assign dst_base = commit_op.dst;
  assign op_group = group_mask(commit_op.width_log2);

  assign do_bank = commit_live && (op_is_write || op_is_invalidate || op_is_ad_write ||
      ((op_is_move || op_is_refresh) && !read_failed));
  // A CHECK that corrects its source writes it back in its own commit.
  // Otherwise a second upset before the move would make the word
  // uncorrectable after the command has passed its checks. A shadow fix
  // writes back its quad around any uncorrectable word.
  assign do_write_back = commit_live && shadow_single != '0 &&
      (op_is_fix || (op_is_check && !read_failed));
  assign do_shadow = do_write_back || (commit_live && (op_is_write || op_is_invalidate ||
      op_is_ad_write || ((op_is_move || op_is_refresh) && !read_failed)));
  assign write_row_en = op_is_fix ? ~shadow_double : '1;
  assign shadow_lanes = (op_group & write_row_en) << dst_base.row[LANE_W-1:0];
  assign ad_poison = op_is_refresh && read_failed && commit_op.poison;
  assign do_ad = commit_live && (op_is_write || op_is_ad_write || ad_poison ||
      ((op_is_move || op_is_refresh) && !read_failed));
  assign do_hit = commit_live && (op_is_write || op_is_invalidate || op_is_query ||
      (op_is_move && !read_failed));
  assign shadow_find = commit_live && op_reads_shadow && read_failed;
  assign do_fixed = do_write_back || (commit_live && !read_failed && op_is_refresh &&
      shadow_single != '0);

  // The row selects are decoded a stage early, so that their wide fan-out
  // starts at flops on the way to the shadow encoders. The first part of
  // group row 0 reads the registers below, and every other part of a row
  // reads kept copies of them, which synthesis must not merge.
  // A row takes the operation's fields, the shadow word or zero. Both
  // selects are clear from the reset until the first operation, so the
  // initialization sweep writes zero rows without the flag in front of the
  // encoders.
  logic rows_from_op_q;
  logic rows_shadow_q;
  (* keep *) logic [MAX_GROUP*WORD_PARTS-1:1] rows_from_op_copy_q;
  (* keep *) logic [MAX_GROUP*WORD_PARTS-1:1] rows_shadow_copy_q;
  logic [MAX_GROUP-1:0][WORD_PARTS-1:0] row_from_op;
  logic [MAX_GROUP-1:0][WORD_PARTS-1:0] row_from_shadow;
  logic decode_from_op;
  logic decode_from_shadow;

  assign decode_from_op = decode_q.op.op inside {SOP_WRITE, SOP_AD_WRITE};
  assign decode_from_shadow = !(decode_q.op.op inside {SOP_WRITE, SOP_AD_WRITE, SOP_INVALIDATE});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_from_op_q <= 1'b0;
      rows_shadow_q  <= 1'b0;
    end else if (decode_valid_q) begin
      rows_from_op_q <= decode_from_op;
      rows_shadow_q  <= decode_from_shadow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_from_op_copy_q <= '0;
      rows_shadow_copy_q  <= '0;
    end else if (decode_valid_q) begin
      rows_from_op_copy_q <= {(MAX_GROUP * WORD_PARTS - 1) {decode_from_op}};
      rows_shadow_copy_q  <= {(MAX_GROUP * WORD_PARTS - 1) {decode_from_shadow}};
    end
  end

  assign row_from_op = {rows_from_op_copy_q, rows_from_op_q};
  assign row_from_shadow = {rows_shadow_copy_q, rows_shadow_q};

  // The two row selects are never set together, so each field is an OR of
  // two masked sources.
  always_comb begin
    for (int row = 0; row < MAX_GROUP; row++) begin
      write_rows[row].owner = (row_from_op[row][PART_OWNER] ? commit_op.owner : '0) |
          (row_from_shadow[row][PART_OWNER] ? shadow_rows[row].owner : '0);
      write_rows[row].ad = (row_from_op[row][PART_OWNER] ? commit_op.ad : '0) |
          (row_from_shadow[row][PART_OWNER] ? shadow_rows[row].ad : '0);
      write_rows[row].valid = (row_from_op[row][PART_OWNER] && commit_op.valid[row]) ||
          (row_from_shadow[row][PART_OWNER] && shadow_rows[row].valid);
      write_rows[row].x = (row_from_op[row][PART_X] ? commit_op.x[row] : '0) |
          (row_from_shadow[row][PART_X] ? shadow_rows[row].x : '0);
      write_rows[row].y = (row_from_op[row][PART_Y] ? commit_op.y[row] : '0) |
          (row_from_shadow[row][PART_Y] ? shadow_rows[row].y : '0);
    end
  end

  always_comb begin
    bank_next = '0;
    bank_next.en = 1'b1;
    bank_next.slot = dst_base;
    bank_next.width_log2 = commit_op.width_log2;
    for (int row = 0; row < MAX_GROUP; row++) begin
      if (op_group[row]) begin
        bank_next.valid[row] = write_rows[row].valid;
        bank_next.x[row] = write_rows[row].x;
        bank_next.y[row] = write_rows[row].y;
      end
    end
    bank_next.parity_invert = csr_writer_inject_parity;
  end

  always_comb begin
    bank_init = '0;
    bank_init.en = 1'b1;
    bank_init.slot = init_slot;
    bank_init.width_log2 = 2'd2;
  end

  always_comb begin
    ad_next.en = do_ad;
    ad_next.slot = dst_base;
    ad_next.data = ad_poison ? '0 : (op_is_write || op_is_ad_write) ? commit_op.ad :
        shadow_rows[0].ad;
    ad_next.poison = ad_poison;
    ad_next.inject_flips = csr_writer_inject_ad;
  end

  always_comb begin
    hit_next = '0;
    if (do_hit) begin
      if (op_is_query) begin
        hit_next.op = HIT_QUERY;
        hit_next.clear = commit_op.hit_clear;
        hit_next.dst = commit_op.dst;
      end else if (commit_op.retire_moved) begin
        hit_next.op  = HIT_MERGE;
        hit_next.dst = commit_op.moved_to;
        hit_next.src = commit_op.dst;
      end else begin
        hit_next.op  = HIT_CLEAR;
        hit_next.dst = commit_op.dst;
      end
    end
  end

  // Injection is left pending through the initialization sweep.
  assign writer_csr_inject_used[0] = do_ad && csr_writer_inject_ad != '0;
  assign writer_csr_inject_used[1] = do_shadow && csr_writer_inject_shadow != '0;
  assign writer_csr_inject_used[2] = do_bank && csr_writer_inject_parity;

  // Quad valid bits after the write, in lane order
  assign dst_lanes = lanes_of(dst_base.row[LANE_W-1:0], commit_op.width_log2);

  always_comb begin
    merged_valid = mirror_valid;
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      if (dst_lanes[lane]) begin
        merged_valid[lane] = write_rows[LANE_W'(lane)-dst_base.row[LANE_W-1:0]].valid;
      end
    end
  end

  // SHADOW STORE
  // The lane base of the staged write is held one-hot beside the commit
  // register that it follows, in kept copies for slices of each RAM lane.
  // It stays at lane 0 through the initialization sweep.
  (* keep *) logic [MAX_GROUP-1:0][ROTATE_COPIES-1:0][MAX_GROUP-1:0] shadow_rotate_q;
  logic [MAX_GROUP-1:0] rotate_next;

  assign rotate_next = MAX_GROUP'(1) << decode_q.op.dst.row[LANE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_rotate_q <= {(MAX_GROUP * ROTATE_COPIES) {MAX_GROUP'(1)}};
    end else if (decode_valid_q) begin
      shadow_rotate_q <= {(MAX_GROUP * ROTATE_COPIES) {rotate_next}};
    end
  end

  assign shadow_write_request = init_active_q || do_shadow;

  sol_shadow #(
      .ROTATE_COPIES(ROTATE_COPIES)
  ) u_shadow (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .writer_shadow_read_en         (issue_commit_read_en),
      .writer_shadow_read_slot       (issue_commit_read_slot),
      .writer_shadow_read_width_log2 (issue_commit_read_width_log2),
      .writer_shadow_write_en        (shadow_write_request),
      .writer_shadow_write_slot      (init_active_q ? init_slot : dst_base),
      .writer_shadow_write_width_log2(init_active_q ? 2'd2 : commit_op.width_log2),
      .writer_shadow_write_row_en    (init_active_q ? '1 : write_row_en),
      .writer_shadow_write_rotate    (shadow_rotate_q),
      .writer_shadow_write_rows      (write_rows),
      .writer_shadow_write_flips     (init_active_q ? 2'd0 : csr_writer_inject_shadow),
      .shadow_writer_rows_q          (shadow_rows),
      .shadow_writer_single_error_q  (shadow_single),
      .shadow_writer_double_error_q  (shadow_double)
  );

  assign mirror_write_en = init_active_q || do_bank;
  assign mirror_wdata = init_active_q ? '0 : merged_valid;

  sol_ram_1r1w #(
      .DEPTH(NUM_QUADS),
      .WIDTH(MAX_GROUP)
  ) u_mirror (
      .clk    (clk),
      .rd_en  (mirror_read_en),
      .rd_addr(quad_of(decode_q.op.dst)),
      .rd_data(mirror_valid),
      .wr_en  (mirror_write_en),
      .wr_addr(init_active_q ? init_quad_q : quad_of(dst_base)),
      .wr_data(mirror_wdata)
  );

  // BANK WRITE
  logic bank_write_en_q;
  bank_write_t bank_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_write_en_q <= 1'b0;
    end else begin
      bank_write_en_q <= init_active_q || do_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (init_active_q || do_bank) begin
      bank_write_q <= init_active_q ? bank_init : bank_next;
    end
  end

  always_comb begin
    writer_bank_write = bank_write_q;
    writer_bank_write.en = bank_write_en_q;
  end

  // DELAYED AD WRITE AND HIT OPERATION
  // Stage 0 holds the write in the cycle of its bank write, so the output
  // register is exactly AD_WRITE_DELAY cycles behind it.
  ad_write_t [AD_WRITE_DELAY-1:0] ad_pipe_q;
  hit_op_t   [AD_WRITE_DELAY-1:0] hit_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_pipe_q <= '0;
      hit_pipe_q <= '0;
      writer_adram_write <= '0;
      writer_csr_hit_op <= '0;
    end else begin
      ad_pipe_q[0]  <= ad_next;
      hit_pipe_q[0] <= hit_next;
      for (int stage = 1; stage < AD_WRITE_DELAY; stage++) begin
        ad_pipe_q[stage]  <= ad_pipe_q[stage-1];
        hit_pipe_q[stage] <= hit_pipe_q[stage-1];
      end
      writer_adram_write <= ad_pipe_q[AD_WRITE_DELAY-1];
      writer_csr_hit_op  <= hit_pipe_q[AD_WRITE_DELAY-1];
    end
  end

  assign query_done = issue_commit_query_wait && writer_csr_hit_op.op == HIT_QUERY;
  assign commit_issue_query_done = query_done;
  assign commit_issue_query_skipped = query_skipped;

  // SEARCH COUNT AND STAMP
  // The stamp counts the searches up to and including the cycle of the
  // bank write, because a search in that cycle still sees the old rows. The
  // count one above is kept in a register, so the stamp of that cycle is a
  // select rather than an add.
  seq_t search_seq_plus_q;
  seq_t search_seq_next;
  logic effect_query_q;
  seq_t query_stamp_q;

  assign search_seq_next = keybld_writer_search_valid_q5 ? search_seq_plus_q :
                                                          writer_cmd_search_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_cmd_search_seq <= SEQ_START;
      search_seq_plus_q <= SEQ_START + 1'b1;
    end else if (keybld_writer_search_valid_q5) begin
      writer_cmd_search_seq <= search_seq_plus_q;
      search_seq_plus_q <= search_seq_plus_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      effect_query_q <= 1'b0;
    end else begin
      effect_query_q <= commit_live && op_is_query;
    end
  end

  always_ff @(posedge clk) begin
    if (effect_query_q) begin
      query_stamp_q <= search_seq_next;
    end
  end

  // RESPONSE
  // An operation answers in the cycle of its bank write, and a HIT_QUERY
  // once its hit bit has come back. A skipped HIT_QUERY answers at once.
  logic resp_query_q;
  slot_status_e resp_status_q;
  logic resp_moved_q;
  logic resp_hit_q;
  slot_t resp_err_slot_q;
  owner_t resp_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_cmd_resp_valid <= 1'b0;
      resp_query_q <= 1'b0;
    end else begin
      writer_cmd_resp_valid <= (commit && commit_q.engine && (!op_is_query || commit_skip_q)) ||
          query_done;
      resp_query_q <= query_done;
    end
  end

  always_ff @(posedge clk) begin
    if (query_done) begin
      resp_status_q   <= SOP_OK;
      resp_moved_q    <= 1'b0;
      resp_hit_q      <= csr_writer_hit_bit;
      resp_err_slot_q <= '0;
      resp_owner_q    <= '0;
    end else if (commit && commit_skip_q) begin
      resp_status_q   <= SOP_SKIPPED;
      resp_moved_q    <= 1'b0;
      resp_hit_q      <= 1'b0;
      resp_err_slot_q <= '0;
      resp_owner_q    <= '0;
    end else if (commit) begin
      resp_status_q   <= (op_reads_shadow && read_failed) ? SOP_SHADOW_ERR : SOP_OK;
      resp_moved_q    <= op_is_move && !read_failed;
      resp_hit_q      <= 1'b0;
      resp_err_slot_q <= (op_reads_shadow && read_failed) ? error_slot : '0;
      resp_owner_q    <= (op_is_check && !read_failed) ? shadow_rows[0].owner : '0;
    end
  end

  always_comb begin
    writer_cmd_resp.status = resp_status_q;
    writer_cmd_resp.moved = resp_moved_q;
    writer_cmd_resp.stamp = resp_query_q ? query_stamp_q : search_seq_next;
    writer_cmd_resp.hit = resp_hit_q;
    writer_cmd_resp.err_slot = resp_err_slot_q;
    writer_cmd_resp.owner = resp_owner_q;
  end

  // LOST MARKS
  // Only a find that meets an entry with an unmarked uncorrectable row is
  // counted. The marks of a source quad are read in the decode stage.
  logic  lost_read_en;
  logic  shadow_count;
  slot_t shadow_count_slot;

  assign lost_read_en = decode_valid_q && reads_shadow(decode_q.op.op);

  sol_writer_lost u_lost (
      .clk                    (clk),
      .writer_lost_map        (bankmap_writer_map),
      .writer_lost_init_en    (init_active_q),
      .writer_lost_init_quad  (init_quad_q),
      .writer_lost_read_en    (lost_read_en),
      .writer_lost_read_slot  (decode_q.op.src),
      .writer_lost_find_en    (shadow_find),
      .writer_lost_find_slot  (commit_op.src),
      .writer_lost_find_rows  (shadow_double),
      .writer_lost_clear_en   (do_shadow),
      .writer_lost_clear_slot (dst_base),
      .writer_lost_clear_lanes(shadow_lanes),
      .lost_writer_count      (shadow_count),
      .lost_writer_count_slot (shadow_count_slot)
  );

  // SHADOW ERROR REPORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_csr_shadow_err <= 1'b0;
      writer_csr_shadow_err_slot <= '0;
      writer_csr_shadow_fixed <= 1'b0;
    end else begin
      writer_csr_shadow_err   <= shadow_count;
      writer_csr_shadow_fixed <= do_fixed;
      if (shadow_count) begin
        writer_csr_shadow_err_slot <= shadow_count_slot;
      end
    end
  end

  // VALID COUNTS
  logic count_en_q;
  bank_idx_t count_bank_q;
  logic [MAX_GROUP-1:0] count_old_q;
  logic [MAX_GROUP-1:0] count_new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_en_q <= 1'b0;
    end else begin
      count_en_q <= do_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (do_bank) begin
      count_bank_q <= dst_base.bank;
      count_old_q  <= mirror_valid;
      count_new_q  <= merged_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_valid_count <= '0;
    end else if (count_en_q) begin
      writer_valid_count[count_bank_q] <= writer_valid_count[count_bank_q] +
          COUNT_W'(ones(count_new_q)) - COUNT_W'(ones(count_old_q));
    end
  end

endmodule
