// Reference counts and host read checks of sol_stats.
module sol_stats_chk
  import sol_pkg::*;
#(
    parameter int NUM_IDS = NUM_COUNTERS,
    parameter int PKT_W   = CNT_PKT_W,
    parameter int BYTE_W  = CNT_BYTE_W
) (
    // verilator lint_off UNUSEDSIGNAL
    input logic                                 clk,
    input logic                                 rst_n,
    input stats_upd_t                           result_stats_upd_q11,
    input logic                                 cmd_stats_cpl_valid,
    input seq_t                                 cmd_stats_cpl_seq,
    input logic                                 csr_stats_req_valid,
    input stats_req_t                           csr_stats_req,
    input logic                                 stats_csr_resp_valid,
    input stats_resp_t                          stats_csr_resp,
    input stats_inject_t                        csr_stats_inject,
    input logic                                 stats_csr_inject_used,
    input logic          [NUM_CNT_KINDS-1:0]    stats_csr_uncorrectable,
    input cnt_id_t       [NUM_CNT_KINDS-1:0]    stats_csr_err_index
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int INDEX_W = (NUM_IDS > 1) ? $clog2(NUM_IDS) : 1;
  localparam int RESPONSE_CYCLES = 40;
  localparam int HISTORY = RESPONSE_CYCLES + 2;  // lookups from request to response
  localparam int HISTORY_W = $clog2(HISTORY + 1);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic index_t index_of(cnt_id_t id);
    return index_t'(int'(id) % NUM_IDS);
  endfunction

  // Order by the sign of the difference, as sequence numbers wrap at 2^32
  function automatic logic seq_before(seq_t first, seq_t second);
    seq_t difference;
    difference = first - second;
    return difference[SEQ_W-1];
  endfunction

  stats_upd_t lookup;
  stats_resp_t response;
  logic response_clears_one;
  logic response_clears_kind;
  logic injected;
  index_t request_index;

  assign lookup = result_stats_upd_q11;
  assign response = stats_csr_resp;

  // The assertions are disabled by this flop rather than by rst_n, so that
  // rst_n is never used as data next to its use as an asynchronous reset.
  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // LOOKUP ORDER AND COMPLETIONS
  seq_t next_seq_q;  // first lookup not yet seen at stage 11
  logic commit_seen_q;
  seq_t commit_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= SEQ_START;
      commit_seen_q <= 1'b0;
      commit_seq_q <= '0;
    end else begin
      if (lookup.valid) begin
        next_seq_q <= lookup.seq + 1'b1;
      end
      if (cmd_stats_cpl_valid) begin
        commit_seen_q <= 1'b1;
        commit_seq_q <= cmd_stats_cpl_seq;
      end
    end
  end

  // OPEN REQUEST
  logic open_q;
  stats_req_t request_q;
  seq_t entry_seq_q;  // no lookup below it may follow the boundary
  logic entry_commit_seen_q;
  seq_t entry_commit_q;
  logic boundary_seen_q;
  seq_t boundary_q;
  logic injected_q;

  assign request_index = index_of(request_q.id);
  assign response_clears_kind = request_q.clear_kind && !response.error;
  assign response_clears_one = request_q.clear && !request_q.clear_kind && !response.error;
  assign injected = injected_q || csr_stats_inject.flips != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      request_q <= '0;
      entry_seq_q <= '0;
      entry_commit_seen_q <= 1'b0;
      entry_commit_q <= '0;
      boundary_seen_q <= 1'b0;
      boundary_q <= '0;
      injected_q <= 1'b0;
    end else begin
      injected_q <= injected;
      if (csr_stats_req_valid) begin
        open_q <= 1'b1;
        request_q <= csr_stats_req;
        entry_seq_q <= next_seq_q;
        entry_commit_seen_q <= commit_seen_q;
        entry_commit_q <= commit_seq_q;
      end else if (stats_csr_resp_valid) begin
        open_q <= 1'b0;
      end
      if (stats_csr_resp_valid) begin
        boundary_seen_q <= 1'b1;
        boundary_q <= response.boundary;
      end
    end
  end

  // REFERENCE COUNTS
  // Lookups from the request cycle to the response wait in a history, since
  // only the response tells which side of the boundary they fall on.
  logic [PKT_W-1:0] ref_pkts_q[NUM_CNT_KINDS][NUM_IDS];
  logic [BYTE_W-1:0] ref_bytes_q[NUM_CNT_KINDS][NUM_IDS];
  logic ref_lost_q[NUM_CNT_KINDS][NUM_IDS];  // restarted after an uncorrectable word
  logic lost_in_window_q[NUM_CNT_KINDS][NUM_IDS];
  stats_upd_t history_q[HISTORY];
  logic [HISTORY_W-1:0] history_count_q;

  task automatic count_lookup(stats_upd_t counted);
    for (int kind = 0; kind < NUM_CNT_KINDS; kind++) begin
      if (counted.win[kind]) begin
        ref_pkts_q[kind][index_of(counted.id[kind])] += 1'b1;
        ref_bytes_q[kind][index_of(counted.id[kind])] += BYTE_W'(counted.len);
      end
    end
  endtask

  logic [PKT_W-1:0] expect_pkts;
  logic [BYTE_W-1:0] expect_bytes;
  logic expect_known;

  always_comb begin
    expect_pkts = ref_pkts_q[request_q.kind][request_index];
    expect_bytes = ref_bytes_q[request_q.kind][request_index];
    expect_known = !ref_lost_q[request_q.kind][request_index]
        && !lost_in_window_q[request_q.kind][request_index];
    for (int place = 0; place < HISTORY; place++) begin
      if (place < int'(history_count_q)
          && seq_before(history_q[place].seq, response.boundary)
          && history_q[place].win[request_q.kind]
          && index_of(history_q[place].id[request_q.kind]) == request_index) begin
        expect_pkts = expect_pkts + 1'b1;
        expect_bytes = expect_bytes + BYTE_W'(history_q[place].len);
      end
    end
  end

  // The counts are updated in place with blocking assignments, because one
  // response can move a counter several times (history, zeroing, history).
  // verilator lint_off BLKSEQ
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int kind = 0; kind < NUM_CNT_KINDS; kind++) begin
        for (int index = 0; index < NUM_IDS; index++) begin
          ref_pkts_q[kind][index] = '0;
          ref_bytes_q[kind][index] = '0;
          ref_lost_q[kind][index] = 1'b0;
          lost_in_window_q[kind][index] = 1'b0;
        end
      end
      history_count_q = '0;
    end else begin
      automatic logic window = open_q || csr_stats_req_valid;

      // Restarted words
      for (int kind = 0; kind < NUM_CNT_KINDS; kind++) begin
        if (stats_csr_uncorrectable[kind]) begin
          ref_lost_q[kind][index_of(stats_csr_err_index[kind])] = 1'b1;
          if (window) begin
            lost_in_window_q[kind][index_of(stats_csr_err_index[kind])] = 1'b1;
          end
        end
      end

      // This cycle's lookup
      if (lookup.valid && window) begin
        if (int'(history_count_q) < HISTORY) begin
          history_q[history_count_q] = lookup;
          history_count_q = history_count_q + 1'b1;
        end
      end else if (lookup.valid) begin
        count_lookup(lookup);
      end

      // Settle the history at the response
      if (stats_csr_resp_valid && open_q) begin
        for (int place = 0; place < int'(history_count_q); place++) begin
          if (seq_before(history_q[place].seq, response.boundary)) begin
            count_lookup(history_q[place]);
          end
        end
        for (int index = 0; index < NUM_IDS; index++) begin
          if (response_clears_kind || (response_clears_one && index == int'(request_index))) begin
            ref_pkts_q[request_q.kind][index] = '0;
            ref_bytes_q[request_q.kind][index] = '0;
            ref_lost_q[request_q.kind][index] = lost_in_window_q[request_q.kind][index];
          end
        end
        for (int place = 0; place < int'(history_count_q); place++) begin
          if (!seq_before(history_q[place].seq, response.boundary)) begin
            count_lookup(history_q[place]);
          end
        end
        for (int kind = 0; kind < NUM_CNT_KINDS; kind++) begin
          for (int index = 0; index < NUM_IDS; index++) begin
            lost_in_window_q[kind][index] = 1'b0;
          end
        end
        history_count_q = '0;
      end
    end
  end
  // verilator lint_on BLKSEQ

  default clocking @(posedge clk);
  endclocking

  default disable iff (!out_of_reset_q);

  // INPUTS
  a_inputs_known :
  assert property (!$isunknown(
      {lookup.valid, cmd_stats_cpl_valid, csr_stats_req_valid, csr_stats_inject.flips}
  ));

  a_lookup_in_order :
  assert property (lookup.valid |-> lookup.seq == next_seq_q);

  a_request_when_idle :
  assert property (csr_stats_req_valid |-> !open_q);

  // RESPONSE HANDSHAKE
  a_outputs_known :
  assert property (!$isunknown({stats_csr_resp_valid, stats_csr_uncorrectable}));

  a_response_requested :
  assert property (stats_csr_resp_valid |-> open_q);

  a_response_bound :
  assert property (csr_stats_req_valid |-> ##[1:RESPONSE_CYCLES] stats_csr_resp_valid);

  // BOUNDARY
  a_boundary_after_entry :
  assert property (stats_csr_resp_valid |-> !seq_before(response.boundary, entry_seq_q));

  a_boundary_after_commit :
  assert property (stats_csr_resp_valid && entry_commit_seen_q
      |-> !seq_before(response.boundary, entry_commit_q));

  a_boundary_seen :
  assert property (stats_csr_resp_valid |-> !seq_before(next_seq_q, response.boundary));

  a_boundary_order :
  assert property (stats_csr_resp_valid && boundary_seen_q
      |-> !seq_before(response.boundary, boundary_q));

  // COUNTS
  a_read_exact :
  assert property (stats_csr_resp_valid && !request_q.clear && !request_q.clear_kind
      && !response.error && expect_known
      |-> response.pkts == CNT_PKT_W'(expect_pkts) && response.bytes == CNT_BYTE_W'(expect_bytes));

  a_read_clear_exact :
  assert property (stats_csr_resp_valid && request_q.clear && !request_q.clear_kind
      && !response.error && expect_known
      |-> response.pkts == CNT_PKT_W'(expect_pkts) && response.bytes == CNT_BYTE_W'(expect_bytes));

  a_clear_kind_no_counts :
  assert property (stats_csr_resp_valid && request_q.clear_kind
      |-> response.pkts == '0 && response.bytes == '0);

  a_error_no_counts :
  assert property (stats_csr_resp_valid && response.error
      |-> response.pkts == '0 && response.bytes == '0);

  // ERRORS
  a_no_error_without_inject :
  assert property (stats_csr_resp_valid && !injected |-> !response.error);

  a_no_uncorrectable_without_inject :
  assert property (!injected |-> stats_csr_uncorrectable == '0);

endmodule

bind sol_stats sol_stats_chk #(
    .NUM_IDS(NUM_IDS),
    .PKT_W  (PKT_W),
    .BYTE_W (BYTE_W)
) u_stats_chk (
    .*
);
