// Proof harness of the slot writer against an in-order model of its operations.
module sol_fv_writer
  import sol_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                op_valid,
    input slot_op_e                            op_code,
    input row_idx_t                            op_dst,
    input row_idx_t                            op_src,
    input logic     [          1:0]            op_width_log2,
    input logic     [MAX_GROUP-1:0]            op_row_valid,
    input logic     [MAX_GROUP-1:0][ROW_W-1:0] op_x,
    input logic     [MAX_GROUP-1:0][ROW_W-1:0] op_y,
    input ad_t                                 op_ad,
    input owner_t                              op_owner,
    input logic                                op_hit_clear,
    input logic                                op_retire_moved,
    input row_idx_t                            op_moved_to,
    input logic                                adram_refresh_valid,
    input row_idx_t                            adram_refresh_row,
    input logic                                scrub_refresh_valid,
    input row_idx_t                            scrub_refresh_row,
    input logic                                scrub_fix_valid,
    input row_idx_t                            scrub_fix_row,
    input table_e                              map_table,
    input logic                                search_valid,
    input logic                                hit_bit
);
  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int DEPTH = 8;  // operations in flight that the model can track
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int CYCLE_W = 8;
  localparam int NUM_REPAIR = 3;

  // Bounds in cycles
  localparam int INIT_BOUND = NUM_ROWS;
  // Capture to bank write or data write. A read waits up to 4 cycles behind
  // the shadow write stage, then 4 stages to the bank write and
  // AD_WRITE_DELAY more to the data write.
  localparam int EFFECT_BOUND = 13;
  localparam int ANSWER_BOUND = 12;  // engine operation taken to its response
  localparam int ENGINE_WAIT_BOUND = 30;
  localparam int REPAIR_WAIT_OPS = 24;  // three ports, one repair per eight engine operations
  localparam int REPAIR_QUIET_BOUND = 30;

  // Free low bits of the associated data and owner in the proof
`ifdef SOL_FV_DATA_AD
  localparam int DATA_W = 3;
`else
  localparam int DATA_W = 0;
`endif

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  function automatic logic [LANE_W-1:0] group_mask(logic [1:0] width_log2);
    return LANE_W'((1 << width_log2) - 1);
  endfunction

  function automatic logic writes_bank(slot_op_e code);
    return code inside {SOP_WRITE, SOP_MOVE, SOP_INVALIDATE, SOP_AD_WRITE, SOP_REFRESH};
  endfunction

  // DESIGN
  slot_op_t cmd_writer_op;
  logic writer_cmd_op_ready;
  logic writer_cmd_resp_valid;
  slot_resp_t writer_cmd_resp;
  logic writer_adram_refresh_ready;
  logic writer_scrub_refresh_ready;
  logic writer_scrub_fix_ready;
  bank_map_t bankmap_writer_map;
  seq_t writer_cmd_search_seq;
  bank_write_t writer_bank_write;
  ad_write_t writer_adram_write;
  hit_op_t writer_csr_hit_op;
  logic [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count;
  logic writer_init_done;
  logic [2:0] writer_csr_inject_used;
  logic writer_csr_shadow_err;
  slot_t writer_csr_shadow_err_slot;
  logic writer_csr_shadow_fixed;
  logic writer_cmd_squash;
  logic squash_clear;

  always_comb begin
    cmd_writer_op = '0;
    cmd_writer_op.op = op_code;
    cmd_writer_op.dst.row = op_dst;
    cmd_writer_op.src.row = op_src;
    cmd_writer_op.width_log2 = op_width_log2;
    cmd_writer_op.valid = op_row_valid;
    cmd_writer_op.x = op_x;
    cmd_writer_op.y = op_y;
    cmd_writer_op.ad = op_ad;
    cmd_writer_op.owner = op_owner;
    cmd_writer_op.hit_clear = op_hit_clear;
    cmd_writer_op.retire_moved = op_retire_moved;
    cmd_writer_op.moved_to.row = op_moved_to;
  end

  assign bankmap_writer_map[0] = '{assigned: 1'b1, table_id: map_table, rank: '0};

  sol_slot_writer u_writer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cmd_writer_op_valid          (op_valid),
      .writer_cmd_op_ready          (writer_cmd_op_ready),
      .cmd_writer_op                (cmd_writer_op),
      .writer_cmd_resp_valid        (writer_cmd_resp_valid),
      .writer_cmd_resp              (writer_cmd_resp),
      .writer_cmd_squash            (writer_cmd_squash),
      .cmd_writer_squash_clear      (squash_clear),
      .adram_writer_refresh_valid   (adram_refresh_valid),
      .writer_adram_refresh_ready   (writer_adram_refresh_ready),
      .adram_writer_refresh_slot    (slot_t'{bank: '0, row: adram_refresh_row}),
      .adram_writer_refresh_poison  (1'b0),
      .scrub_writer_refresh_valid   (scrub_refresh_valid),
      .writer_scrub_refresh_ready   (writer_scrub_refresh_ready),
      .scrub_writer_refresh_slot    (slot_t'{bank: '0, row: scrub_refresh_row}),
      .scrub_writer_fix_valid       (scrub_fix_valid),
      .writer_scrub_fix_ready       (writer_scrub_fix_ready),
      .scrub_writer_fix_slot        (slot_t'{bank: '0, row: scrub_fix_row}),
      .bankmap_writer_map           (bankmap_writer_map),
      .keybld_writer_search_valid_q5(search_valid),
      .writer_cmd_search_seq        (writer_cmd_search_seq),
      .writer_bank_write            (writer_bank_write),
      .writer_adram_write           (writer_adram_write),
      .writer_csr_hit_op            (writer_csr_hit_op),
      .csr_writer_hit_bit           (hit_bit),
      .writer_valid_count           (writer_valid_count),
      .writer_init_done             (writer_init_done),
      .csr_writer_inject_ad         (2'd0),
      .csr_writer_inject_shadow     (2'd0),
      .csr_writer_inject_parity     (1'b0),
      .writer_csr_inject_used       (writer_csr_inject_used),
      .writer_csr_shadow_err        (writer_csr_shadow_err),
      .writer_csr_shadow_err_slot   (writer_csr_shadow_err_slot),
      .writer_csr_shadow_fixed      (writer_csr_shadow_fixed)
  );

  // ENVIRONMENT
  // Requests hold until taken and name aligned groups of the one bank. In
  // the proof, each task frees only the data that its properties look at,
  // because the data paths are what slows the solver.
  logic engine_accept;
  logic engine_waiting_q;
  slot_op_t engine_op_q;
  logic [NUM_REPAIR-1:0] repair_valid;
  logic [NUM_REPAIR-1:0] repair_ready;
  row_idx_t [NUM_REPAIR-1:0] repair_row;
  logic [NUM_REPAIR-1:0] repair_waiting_q;
  row_idx_t [NUM_REPAIR-1:0] repair_row_q;
  logic [LANE_W-1:0] op_mask;
  logic op_legal;
  logic requests_hold;

  assign engine_accept = op_valid && writer_cmd_op_ready;
  assign op_mask = group_mask(op_width_log2);
  assign repair_valid = {scrub_fix_valid, scrub_refresh_valid, adram_refresh_valid};
  assign repair_ready = {
    writer_scrub_fix_ready, writer_scrub_refresh_ready, writer_adram_refresh_ready
  };
  assign repair_row = {scrub_fix_row, scrub_refresh_row, adram_refresh_row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_waiting_q <= 1'b0;
      repair_waiting_q <= '0;
    end else begin
      engine_waiting_q <= op_valid && !writer_cmd_op_ready;
      repair_waiting_q <= repair_valid & ~repair_ready;
    end
  end

  always_ff @(posedge clk) begin
    engine_op_q  <= cmd_writer_op;
    repair_row_q <= repair_row;
  end

  logic data_legal;

`ifdef FORMAL
`ifdef SOL_FV_DATA_KEYS
  assign data_legal = AD_W'(op_ad >> DATA_W) == '0 && OWNER_W'(op_owner >> DATA_W) == '0;
`else
  assign data_legal = AD_W'(op_ad >> DATA_W) == '0 && OWNER_W'(op_owner >> DATA_W) == '0
      && op_row_valid == '0 && op_x == '0 && op_y == '0;
`endif
`else
  assign data_legal = 1'b1;
`endif

  assign op_legal = op_code <= SOP_SHADOW_FIX && op_width_log2 <= 2'd2
      && (LANE_W'(op_dst) & op_mask) == '0 && (LANE_W'(op_src) & op_mask) == '0
      && (LANE_W'(op_moved_to) & op_mask) == '0
      && (op_code != SOP_REFRESH || op_src == op_dst)
      && (op_code != SOP_SHADOW_FIX || (op_src == op_dst && op_width_log2 == 2'd2)) && data_legal;

  always_comb begin
    requests_hold = !engine_waiting_q || (op_valid && cmd_writer_op == engine_op_q);
    for (int port = 0; port < NUM_REPAIR; port++) begin
      requests_hold = requests_hold && (!repair_waiting_q[port]
          || (repair_valid[port] && repair_row[port] == repair_row_q[port]));
    end
  end

  environment_op_legal :
  assume property (@(posedge clk) !op_valid || op_legal);
  environment_requests_hold :
  assume property (@(posedge clk) !rst_n || requests_hold);

  // SEARCH COUNT
  // searches_upto counts every search up to and including this cycle.
  seq_t searches_q;
  seq_t searches_upto;
  seq_t [AD_WRITE_DELAY-1:0] searches_upto_q;
  cycle_t cycle_q;

  assign searches_upto = searches_q + seq_t'(search_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      searches_q <= '0;
      searches_upto_q <= '0;
      cycle_q <= '0;
    end else begin
      searches_q <= searches_upto;
      searches_upto_q <= {searches_upto_q[AD_WRITE_DELAY-2:0], searches_upto};
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // MODEL
  // Operations take effect in the order the writer takes them, so the model
  // applies each one when it is taken and queues what it must produce.
  // The initialization leaves every word cleared.
  logic capture;
  slot_op_t captured;
  logic [LANE_W-1:0] refresh_mask;
  row_idx_t refresh_row;
  shadow_row_t [BANK_ROWS-1:0] model_q;
  shadow_row_t [MAX_GROUP-1:0] captured_rows;
  logic [MAX_GROUP-1:0] captured_lanes;

  assign capture = engine_accept || repair_ready != '0;
  assign refresh_mask = group_mask(table_width_log2(map_table));
  assign refresh_row = writer_adram_refresh_ready ? adram_refresh_row : scrub_refresh_row;

  always_comb begin
    captured = cmd_writer_op;
    if (writer_scrub_fix_ready) begin
      captured = '0;
      captured.op = SOP_SHADOW_FIX;
      captured.width_log2 = 2'd2;
      captured.dst.row = scrub_fix_row & ~row_idx_t'(group_mask(2'd2));
      captured.src.row = captured.dst.row;
    end else if (writer_adram_refresh_ready || writer_scrub_refresh_ready) begin
      captured = '0;
      captured.op = SOP_REFRESH;
      captured.width_log2 = table_width_log2(map_table);
      captured.dst.row = refresh_row & ~row_idx_t'(refresh_mask);
      captured.src.row = captured.dst.row;
    end
  end

  always_comb begin
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      captured_lanes[lane] = LANE_W'(lane) <= group_mask(captured.width_log2);
      case (captured.op)
        SOP_WRITE, SOP_AD_WRITE: begin
          captured_rows[lane] = '{
              owner: captured.owner,
              ad: captured.ad,
              valid: captured.valid[lane],
              x: captured.x[lane],
              y: captured.y[lane]
          };
        end
        SOP_MOVE: captured_rows[lane] = model_q[captured.src.row+row_idx_t'(lane)];
        SOP_INVALIDATE: captured_rows[lane] = '0;
        default: captured_rows[lane] = model_q[captured.dst.row+row_idx_t'(lane)];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= '0;
    end else if (capture) begin
      for (int lane = 0; lane < MAX_GROUP; lane++) begin
        if (captured_lanes[lane]) begin
          model_q[captured.dst.row+row_idx_t'(lane)] <= captured_rows[lane];
        end
      end
    end
  end

  // EXPECTED EFFECTS
  // Bank writes, data writes and hit operations come in operation order.
  // A response carries the search count at its operation's effect: the
  // bank write, or AD_WRITE_DELAY cycles before the hit operation of a
  // HIT_QUERY.
  typedef struct packed {
    row_idx_t                        dst;
    logic [1:0]                      width_log2;
    logic                            move;
    logic                            rewrite;       // AD_WRITE: the whole group, hit bit kept
    logic [MAX_GROUP-1:0]            valid;
    logic [MAX_GROUP-1:0][ROW_W-1:0] x;
    logic [MAX_GROUP-1:0][ROW_W-1:0] y;
    ad_write_t                       ad_write;
    hit_op_t                         hit_op;
    logic                            engine;
    index_t                          engine_index;
    cycle_t                          cycle;
  } bank_entry_t;

  typedef struct packed {
    hit_op_t hit_op;
    logic    seen;
    seq_t    stamp;
    logic    hit;
  } query_entry_t;

  typedef struct packed {
    slot_op_e op;
    owner_t   owner;
    cycle_t   cycle;
    logic     written;
    seq_t     stamp;
  } engine_entry_t;

  bank_entry_t [DEPTH-1:0] bank_queue_q;
  query_entry_t [DEPTH-1:0] query_queue_q;
  engine_entry_t [DEPTH-1:0] engine_queue_q;
  index_t bank_head_q;
  index_t bank_tail_q;
  index_t query_head_q;
  index_t query_seen_q;
  index_t query_tail_q;
  index_t engine_head_q;
  index_t engine_tail_q;
  logic [INDEX_W:0] bank_count_q;
  logic [INDEX_W:0] query_count_q;
  logic [INDEX_W:0] engine_count_q;
  bank_entry_t captured_bank;

  always_comb begin
    captured_bank = '0;
    captured_bank.dst = captured.dst.row;
    captured_bank.width_log2 = captured.width_log2;
    captured_bank.move = captured.op == SOP_MOVE;
    captured_bank.rewrite = captured.op == SOP_AD_WRITE;
    for (int lane = 0; lane < MAX_GROUP; lane++) begin
      if (captured_lanes[lane]) begin
        captured_bank.valid[lane] = captured_rows[lane].valid;
        captured_bank.x[lane] = captured_rows[lane].x;
        captured_bank.y[lane] = captured_rows[lane].y;
      end
    end
    if (captured.op != SOP_INVALIDATE) begin
      captured_bank.ad_write = '{
          en: 1'b1,
          slot: captured.dst,
          data: captured_rows[0].ad,
          poison: 1'b0,
          inject_flips: 2'd0
      };
    end
    if (!(captured.op inside {SOP_REFRESH, SOP_AD_WRITE})) begin
      captured_bank.hit_op.op  = captured.retire_moved ? HIT_MERGE : HIT_CLEAR;
      captured_bank.hit_op.dst = captured.retire_moved ? captured.moved_to : captured.dst;
      captured_bank.hit_op.src = captured.retire_moved ? captured.dst : '0;
    end
    captured_bank.engine = engine_accept;
    captured_bank.engine_index = engine_tail_q;
    captured_bank.cycle = cycle_q;
  end

  // OBSERVED EFFECTS
  bank_entry_t bank_head;
  query_entry_t query_seen_entry;
  query_entry_t query_head;
  engine_entry_t engine_head;
  ad_write_t [AD_WRITE_DELAY-1:0] ad_line_q;
  hit_op_t [AD_WRITE_DELAY-1:0] hit_line_q;
  ad_write_t ad_expected;
  hit_op_t hit_expected;
  logic bank_event;
  logic init_write;
  logic query_event;
  logic bank_push;
  logic query_push;
  logic response;
  logic query_answer;

  assign bank_head = bank_queue_q[bank_head_q];
  assign query_seen_entry = query_queue_q[query_seen_q];
  assign query_head = query_queue_q[query_head_q];
  assign engine_head = engine_queue_q[engine_head_q];
  assign bank_event = writer_bank_write.en && bank_count_q != '0;
  assign init_write = writer_bank_write.en && bank_count_q == '0;
  assign ad_expected = ad_line_q[AD_WRITE_DELAY-1];
  assign hit_expected = hit_line_q[AD_WRITE_DELAY-1];
  assign query_event = writer_csr_hit_op.op != HIT_NONE && hit_expected.op == HIT_NONE;
  assign bank_push = capture && writes_bank(captured.op);
  assign query_push = engine_accept && op_code == SOP_HIT_QUERY;
  assign response = writer_cmd_resp_valid;
  assign query_answer = response && engine_head.op == SOP_HIT_QUERY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_head_q <= '0;
      bank_tail_q <= '0;
      query_head_q <= '0;
      query_seen_q <= '0;
      query_tail_q <= '0;
      engine_head_q <= '0;
      engine_tail_q <= '0;
      bank_count_q <= '0;
      query_count_q <= '0;
      engine_count_q <= '0;
      ad_line_q <= '0;
      hit_line_q <= '0;
    end else begin
      ad_line_q <= {
        ad_line_q[AD_WRITE_DELAY-2:0], bank_event ? bank_head.ad_write : ad_write_t'('0)
      };
      hit_line_q <= {hit_line_q[AD_WRITE_DELAY-2:0], bank_event ? bank_head.hit_op : hit_op_t'('0)};
      bank_tail_q <= bank_tail_q + index_t'(bank_push);
      bank_head_q <= bank_head_q + index_t'(bank_event);
      query_tail_q <= query_tail_q + index_t'(query_push);
      query_seen_q <= query_seen_q + index_t'(query_event);
      query_head_q <= query_head_q + index_t'(query_answer);
      engine_tail_q <= engine_tail_q + index_t'(engine_accept);
      engine_head_q <= engine_head_q + index_t'(response);
      bank_count_q <= bank_count_q + (INDEX_W + 1)'(bank_push) - (INDEX_W + 1)'(bank_event);
      query_count_q <= query_count_q + (INDEX_W + 1)'(query_push) - (INDEX_W + 1)'(query_answer);
      engine_count_q <= engine_count_q + (INDEX_W + 1)'(engine_accept) - (INDEX_W + 1)'(response);
    end
  end

  always_ff @(posedge clk) begin
    if (bank_push) begin
      bank_queue_q[bank_tail_q] <= captured_bank;
    end
    if (query_push) begin
      query_queue_q[query_tail_q] <= '{
          hit_op: '{
              op: HIT_QUERY,
              clear: op_hit_clear,
              dst: slot_t'{bank: '0, row: op_dst},
              src: '0
          },
          seen: 1'b0,
          stamp: '0,
          hit: 1'b0
      };
    end
    if (engine_accept) begin
      engine_queue_q[engine_tail_q] <= '{
          op: op_code,
          owner: model_q[op_src].owner,
          cycle: cycle_q,
          written: 1'b0,
          stamp: '0
      };
    end
    if (bank_event && bank_head.engine) begin
      engine_queue_q[bank_head.engine_index].written <= 1'b1;
      engine_queue_q[bank_head.engine_index].stamp   <= searches_upto;
    end
    if (query_event) begin
      query_queue_q[query_seen_q].seen  <= 1'b1;
      query_queue_q[query_seen_q].stamp <= searches_upto_q[AD_WRITE_DELAY-1];
      query_queue_q[query_seen_q].hit   <= hit_bit;
    end
  end

  // Bank rows as the bank port has written them
  logic [BANK_ROWS-1:0] bank_valid_q;
  logic [BANK_ROWS-1:0][ROW_W-1:0] bank_x_q;
  logic [BANK_ROWS-1:0][ROW_W-1:0] bank_y_q;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_bank
    logic in_group;
    logic [LANE_W-1:0] part;
    logic [LANE_W-1:0] mask;

    assign mask = group_mask(writer_bank_write.width_log2);
    assign in_group = writer_bank_write.en
        && (row_idx_t'(row) & ~row_idx_t'(mask)) == writer_bank_write.slot.row;
    assign part = LANE_W'(row) & mask;

    always_ff @(posedge clk) begin
      if (in_group) begin
        bank_valid_q[row] <= writer_bank_write.valid[part];
        bank_x_q[row] <= writer_bank_write.x[part];
        bank_y_q[row] <= writer_bank_write.y[part];
      end
    end
  end

  // CHECKS
  logic bank_write_ok;
  logic move_ok;
  logic bank_model_ok;
  logic valid_count_ok;
  logic ad_write_ok;
  logic hit_op_ok;
  logic response_ok;
  logic stamp_ok;
  logic stamp_order_ok;
  logic in_flight_ok;
  logic [ROW_IDX_W:0] model_valid_rows;
  seq_t last_stamp_q;
  logic stamp_seen_q;

  always_comb begin
    bank_write_ok = writer_bank_write.slot.bank == '0 && !writer_bank_write.parity_invert;
    move_ok = 1'b1;
    if (bank_event) begin
      bank_write_ok = bank_write_ok && writer_bank_write.slot.row == bank_head.dst
          && writer_bank_write.width_log2 == bank_head.width_log2;
      for (int lane = 0; lane < MAX_GROUP; lane++) begin
        if (LANE_W'(lane) <= group_mask(bank_head.width_log2)) begin
          bank_write_ok = bank_write_ok && writer_bank_write.valid[lane] == bank_head.valid[lane]
              && writer_bank_write.x[lane] == bank_head.x[lane]
              && writer_bank_write.y[lane] == bank_head.y[lane];
        end
      end
      move_ok = !bank_head.move || bank_write_ok;
    end
  end

  always_comb begin
    bank_model_ok = 1'b1;
    model_valid_rows = '0;
    for (int row = 0; row < BANK_ROWS; row++) begin
      bank_model_ok = bank_model_ok && bank_valid_q[row] == model_q[row].valid
          && bank_x_q[row] == model_q[row].x && bank_y_q[row] == model_q[row].y;
      model_valid_rows = model_valid_rows + (ROW_IDX_W + 1)'(model_q[row].valid);
    end
  end

  assign valid_count_ok = writer_valid_count[0] == model_valid_rows;

  assign ad_write_ok = ad_expected.en ? writer_adram_write == ad_expected : !writer_adram_write.en;

  always_comb begin
    if (hit_expected.op != HIT_NONE) begin
      hit_op_ok = writer_csr_hit_op == hit_expected;
    end else if (query_event) begin
      hit_op_ok = query_count_q != '0 && !query_seen_entry.seen
          && writer_csr_hit_op == query_seen_entry.hit_op;
    end else begin
      hit_op_ok = 1'b1;
    end
  end

  // A response answers the oldest open engine operation. A bank operation
  // answers no earlier than its bank write, a HIT_QUERY after its hit
  // operation. The model has no uncorrectable word, so no MOVE fails and
  // nothing is skipped.
  always_comb begin
    response_ok = 1'b1;
    stamp_ok = 1'b1;
    if (response) begin
      response_ok = engine_count_q != '0 && writer_cmd_resp.status == SOP_OK
          && writer_cmd_resp.moved == (engine_head.op == SOP_MOVE) && writer_cmd_resp.err_slot == '0
          && writer_cmd_resp.owner == (engine_head.op == SOP_CHECK ? engine_head.owner : '0)
          && (engine_head.op == SOP_HIT_QUERY || !writer_cmd_resp.hit);
      if (writes_bank(engine_head.op)) begin
        if (engine_head.written) begin
          stamp_ok = writer_cmd_resp.stamp == engine_head.stamp;
        end else begin
          stamp_ok = bank_event && bank_head.engine && bank_head.engine_index == engine_head_q
              && writer_cmd_resp.stamp == searches_upto;
        end
      end else if (engine_head.op == SOP_HIT_QUERY) begin
        stamp_ok = query_count_q != '0 && query_head.seen
            && writer_cmd_resp.stamp == query_head.stamp && writer_cmd_resp.hit == query_head.hit;
      end
      stamp_ok = stamp_ok && writer_cmd_resp.stamp <= searches_upto;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_stamp_q <= '0;
      stamp_seen_q <= 1'b0;
    end else if (response) begin
      last_stamp_q <= writer_cmd_resp.stamp;
      stamp_seen_q <= 1'b1;
    end
  end

  assign stamp_order_ok = !response || !stamp_seen_q || writer_cmd_resp.stamp >= last_stamp_q;

  // Every queue stays within its depth, and every operation shows its
  // effect and its response within the bound.
  logic [NUM_REPAIR:0] grants;

  assign grants = {repair_ready, engine_accept};

  assign in_flight_ok = (grants & (grants - 1'b1)) == '0
      && bank_count_q < (INDEX_W + 1)'(DEPTH) && query_count_q < (INDEX_W + 1)'(DEPTH)
      && engine_count_q < (INDEX_W + 1)'(DEPTH)
      && (bank_count_q == '0 || cycle_t'(cycle_q - bank_head.cycle) <= cycle_t'(EFFECT_BOUND));

  // INITIALIZATION
  // The initialization writes zeros to every row, ends within its bound and
  // holds every request until it has ended.
  cycle_t init_cycles_q;
  logic init_done_q;
  logic [BANK_ROWS-1:0] init_rows_q;
  logic init_ok;
  logic init_write_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cycles_q <= '0;
      init_done_q   <= 1'b0;
      init_rows_q   <= '0;
    end else begin
      init_done_q <= writer_init_done;
      if (!writer_init_done) begin
        init_cycles_q <= init_cycles_q + 1'b1;
      end
      if (init_write) begin
        for (int row = 0; row < BANK_ROWS; row++) begin
          if ((row_idx_t'(row) & ~row_idx_t'(group_mask(2'd2))) == writer_bank_write.slot.row) begin
            init_rows_q[row] <= 1'b1;
          end
        end
      end
    end
  end

  assign init_ok = (writer_init_done || init_cycles_q < cycle_t'(INIT_BOUND))
      && (writer_init_done || !capture) && (!init_done_q || writer_init_done);
  assign init_write_ok = (!init_write || (!init_done_q && writer_bank_write.width_log2 == 2'd2
      && writer_bank_write.valid == '0 && writer_bank_write.x == '0 && writer_bank_write.y == '0))
      && (!init_done_q || init_rows_q == '1);

  // PROGRESS
  // Ages of the open engine operations, oldest first, so that every one is
  // answered within ANSWER_BOUND cycles of being taken. A repair waits at
  // most REPAIR_WAIT_OPS engine operations, and a bounded number of cycles
  // once the engine has paused.
  cycle_t [DEPTH-1:0] age_q;
  logic [INDEX_W:0] open_q;
  cycle_t engine_wait_q;
  cycle_t [NUM_REPAIR-1:0] repair_ops_q;
  cycle_t [NUM_REPAIR-1:0] repair_quiet_q;
  logic answer_ok;
  logic engine_wait_ok;
  logic repair_ops_ok;
  logic repair_quiet_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q  <= '0;
      open_q <= '0;
    end else begin
      for (int index = 0; index < DEPTH; index++) begin
        cycle_t next_age;
        logic [INDEX_W:0] source;

        source   = (INDEX_W + 1)'(index) + (INDEX_W + 1)'(response);
        next_age = (source < (INDEX_W + 1)'(DEPTH)) ? age_q[source[INDEX_W-1:0]] + 1'b1 : '0;
        if (engine_accept && source == open_q) next_age = '0;
        age_q[index] <= next_age;
      end
      open_q <= open_q + (INDEX_W + 1)'(engine_accept) - (INDEX_W + 1)'(response);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_wait_q  <= '0;
      repair_ops_q   <= '0;
      repair_quiet_q <= '0;
    end else begin
      engine_wait_q <= (op_valid && !writer_cmd_op_ready && writer_init_done) ?
          engine_wait_q + 1'b1 : '0;
      for (int port = 0; port < NUM_REPAIR; port++) begin
        if (!repair_valid[port] || repair_ready[port]) begin
          repair_ops_q[port]   <= '0;
          repair_quiet_q[port] <= '0;
        end else begin
          repair_ops_q[port] <= repair_ops_q[port] + cycle_t'(engine_accept);
          repair_quiet_q[port] <= engine_accept ? '0 :
              repair_quiet_q[port] + cycle_t'(writer_init_done);
        end
      end
    end
  end

  assign answer_ok = (open_q == '0 || age_q[0] <= cycle_t'(ANSWER_BOUND))
      && open_q < (INDEX_W + 1)'(DEPTH) && (!response || open_q != '0);
  assign engine_wait_ok = engine_wait_q <= cycle_t'(ENGINE_WAIT_BOUND);

  always_comb begin
    repair_ops_ok   = 1'b1;
    repair_quiet_ok = 1'b1;
    for (int port = 0; port < NUM_REPAIR; port++) begin
      repair_ops_ok   = repair_ops_ok && repair_ops_q[port] <= cycle_t'(REPAIR_WAIT_OPS);
      repair_quiet_ok = repair_quiet_ok && repair_quiet_q[port] <= cycle_t'(REPAIR_QUIET_BOUND);
    end
  end

  // PROPERTIES
  logic checks_ok;

  assign checks_ok = bank_write_ok && move_ok && (!init_done_q || bank_count_q != '0
      || (bank_model_ok && valid_count_ok)) && ad_write_ok && hit_op_ok && response_ok
      && stamp_ok && stamp_order_ok && in_flight_ok && init_ok && init_write_ok && answer_ok
      && engine_wait_ok && repair_ops_ok && repair_quiet_ok;

  writer_bank_write_of_op :
  assert property (@(posedge clk) !rst_n || bank_write_ok);
  writer_move_copies_source :
  assert property (@(posedge clk) !rst_n || move_ok);
  writer_bank_equals_model :
  assert property (@(posedge clk) !rst_n || !init_done_q || bank_count_q != '0 || bank_model_ok);
  writer_valid_count_of_model :
  assert property (@(posedge clk) !rst_n || !init_done_q || bank_count_q != '0 || valid_count_ok);
  writer_ad_write_delay :
  assert property (@(posedge clk) !rst_n || ad_write_ok);
  writer_hit_op_delay :
  assert property (@(posedge clk) !rst_n || hit_op_ok);
  writer_response_order :
  assert property (@(posedge clk) !rst_n || response_ok);
  writer_stamp_count :
  assert property (@(posedge clk) !rst_n || stamp_ok);
  writer_stamp_order :
  assert property (@(posedge clk) !rst_n || stamp_order_ok);
  writer_effect_bound :
  assert property (@(posedge clk) !rst_n || in_flight_ok);
  writer_init_clears :
  assert property (@(posedge clk) !rst_n || init_write_ok);
  writer_init_bound :
  assert property (@(posedge clk) !rst_n || init_ok);
  writer_answer_bound :
  assert property (@(posedge clk) !rst_n || answer_ok);
  writer_engine_wait :
  assert property (@(posedge clk) !rst_n || engine_wait_ok);
  writer_repair_wait_ops :
  assert property (@(posedge clk) !rst_n || repair_ops_ok);
  writer_repair_wait_quiet :
  assert property (@(posedge clk) !rst_n || repair_quiet_ok);

`ifndef FORMAL
  // SIMULATION FORMS
  sva_bank_write_of_op :
  assert property (@(posedge clk) disable iff (!rst_n) bank_event |-> bank_write_ok);
  sva_move_copies_source :
  assert property (@(posedge clk) disable iff (!rst_n) bank_event && bank_head.move |-> move_ok);
  sva_bank_equals_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_done_q && bank_count_q == '0 |-> bank_model_ok && valid_count_ok);
  sva_ad_after_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_event && bank_head.ad_write.en |-> ##AD_WRITE_DELAY
      writer_adram_write.en && writer_adram_write.slot == $past(
      writer_bank_write.slot, AD_WRITE_DELAY
  ));
  sva_hit_after_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_event && bank_head.hit_op.op != HIT_NONE |-> ##AD_WRITE_DELAY
      writer_csr_hit_op.op != HIT_NONE);
  sva_ad_write_of_op :
  assert property (@(posedge clk) disable iff (!rst_n) writer_adram_write.en |-> ad_write_ok);
  sva_hit_op_of_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_csr_hit_op.op != HIT_NONE |-> hit_op_ok);
  sva_response_order :
  assert property (@(posedge clk) disable iff (!rst_n) response |-> response_ok && stamp_order_ok);
  sva_stamp_count :
  assert property (@(posedge clk) disable iff (!rst_n) response |-> stamp_ok);
  sva_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_accept && open_q == '0 |-> ##[1:ANSWER_BOUND] response);
  sva_engine_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && writer_init_done |-> ##[0:ENGINE_WAIT_BOUND]
      writer_cmd_op_ready);
  sva_repair_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_valid[0] && writer_init_done |-> ##[0:REPAIR_QUIET_BOUND] (repair_ready[0] || engine_accept));
  sva_init_clears :
  assert property (@(posedge clk) disable iff (!rst_n) init_write |-> init_write_ok);
  sva_init_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !writer_init_done |-> !capture);
  sva_repair_wait_ops :
  assert property (@(posedge clk) disable iff (!rst_n) repair_ops_ok);
`endif

  // SQUASH
  // Only the proof with uncorrectable shadow words frees the clear, because
  // the model above has every MOVE write.
`ifdef SOL_FV_SHADOW_UPSETS
  (* anyseq *) logic squash_clear_free;
  assign squash_clear = squash_clear_free;
`else
  assign squash_clear = 1'b0;
`endif

  logic move_failed;
  logic squash_q;
  logic squash_clear_q;

  assign move_failed = response && engine_head.op == SOP_MOVE
      && writer_cmd_resp.status == SOP_SHADOW_ERR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      squash_q <= 1'b0;
      squash_clear_q <= 1'b0;
    end else begin
      squash_q <= writer_cmd_squash;
      squash_clear_q <= squash_clear;
    end
  end

`ifdef SOL_FV_SHADOW_UPSETS
  writer_squash_set :
  assert property (@(posedge clk) !rst_n || !move_failed || writer_cmd_squash);
  writer_squash_cause :
  assert property (@(posedge clk) !rst_n || !writer_cmd_squash || squash_q || move_failed);
  writer_squash_holds :
  assert property (@(posedge clk) !rst_n || !squash_q || squash_clear_q || writer_cmd_squash);
  writer_squash_clear :
  assert property (@(posedge clk) !rst_n || !squash_clear_q || move_failed || !writer_cmd_squash);
  writer_skip_in_squash :
  assert property (@(posedge clk) !rst_n || !response || writer_cmd_resp.status != SOP_SKIPPED
      || (squash_q && !writer_cmd_resp.moved));
`endif

  // COVER
  cover_move_of_written_entry :
  cover property (@(posedge clk) rst_n && bank_event && bank_head.move
      && bank_head.valid != '0 && bank_head.width_log2 == 2'd1);
  cover_query_answered :
  cover property (@(posedge clk) rst_n && query_answer && writer_cmd_resp.hit);
  cover_ad_write :
  cover property (@(posedge clk) rst_n && bank_event && bank_head.rewrite
      && bank_head.ad_write.data != '0);
  cover_check_owner :
  cover property (@(posedge clk) rst_n && response && engine_head.op == SOP_CHECK
      && writer_cmd_resp.owner != '0);
  cover_refresh_in_stream :
  cover property (@(posedge clk) rst_n && bank_event && !bank_head.engine && engine_count_q != '0);
  cover_back_to_back :
  cover property (@(posedge clk) rst_n && bank_event && $past(bank_event) && $past(bank_event, 2));

`ifdef SOL_FV_SHADOW_UPSETS
  cover_move_source_upset :
  cover property (@(posedge clk) rst_n && move_failed && !squash_q);
  cover_skipped_after_upset :
  cover property (@(posedge clk) rst_n && response && writer_cmd_resp.status == SOP_SKIPPED
      && engine_head.op == SOP_WRITE);
`endif

`ifdef FORMAL
  // RESET
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_start_q <= 1'b0;
  end

  always_comb begin
    if (formal_start_q) assume (!rst_n);
  end
`endif

endmodule
