// Per-entry packet and byte counters of the route and ACL winners.
module sol_stats
  import sol_pkg::*;
#(
    parameter int NUM_IDS = NUM_COUNTERS,  // counters per kind, a power of two
    parameter int PKT_W   = CNT_PKT_W,     // 1 to CNT_PKT_W
    parameter int BYTE_W  = CNT_BYTE_W     // 1 to CNT_BYTE_W
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  stats_upd_t                         result_stats_upd_q11,   // one lookup at stage 11
    input  logic                               cmd_stats_cpl_valid,    // a completion left m_axis_cpl
    input  seq_t                               cmd_stats_cpl_seq,      // its commit_seq
    input  logic                               csr_stats_req_valid,    // one cycle, only while not busy
    input  stats_req_t                         csr_stats_req,
    output logic                               stats_csr_resp_valid,   // one cycle
    output stats_resp_t                        stats_csr_resp,
    input  stats_inject_t                      csr_stats_inject,       // armed while flips != 0
    output logic                               stats_csr_inject_used,  // one cycle, the write that used it
    output logic          [NUM_CNT_KINDS-1:0]  stats_csr_uncorrectable,
    output cnt_id_t       [NUM_CNT_KINDS-1:0]  stats_csr_err_index
);

  localparam int INDEX_W = $clog2(NUM_IDS);

  if (NUM_IDS < 2 || NUM_IDS != 2 ** INDEX_W || INDEX_W > CNT_ID_W) begin : g_bad_num_ids
    $error("NUM_IDS must be a power of two from 2 to 2^CNT_ID_W");
  end
  if (PKT_W < 1 || PKT_W > CNT_PKT_W || BYTE_W < 1 || BYTE_W > CNT_BYTE_W) begin : g_bad_widths
    $error("PKT_W and BYTE_W must be 1 to CNT_PKT_W and CNT_BYTE_W");
  end

  // LOOKUP SEQUENCE
  seq_t next_seq_q;  // the next lookup to reach stage 11
  seq_t lookup_next_seq;

  assign lookup_next_seq = result_stats_upd_q11.seq + seq_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= SEQ_START;
    end else if (result_stats_upd_q11.valid) begin
      next_seq_q <= lookup_next_seq;
    end
  end

  // COMPLETION AHEAD
  // A completion whose commit sequence is ahead of the boundary is kept
  // until the lookups reach it, and then forgotten, so that an old one never
  // looks ahead again after 2^31 lookups. A completion leaves at most 16
  // lookups ahead of stage 11.
  logic cpl_ahead_q;
  seq_t cpl_target_q;
  seq_t cpl_lead;
  seq_t cpl_target_lead;

  logic cpl_new_ahead;

  assign cpl_lead = cmd_stats_cpl_seq - next_seq_q;
  assign cpl_target_lead = cpl_target_q - next_seq_q;
  assign cpl_new_ahead = cmd_stats_cpl_valid && !cpl_lead[SEQ_W-1] && cpl_lead != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ahead_q <= 1'b0;
    end else if (cpl_new_ahead) begin
      cpl_ahead_q <= 1'b1;
    end else if (cpl_target_lead[SEQ_W-1] || cpl_target_lead == '0) begin
      cpl_ahead_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_new_ahead) begin
      cpl_target_q <= cmd_stats_cpl_seq;
    end
  end

  // HOST REQUEST HOLD
  // The request waits until its boundary reaches the completion that was
  // ahead in its own cycle; later completions do not extend the wait. The
  // target minus one is kept as well, so the boundary of a cycle with a
  // lookup (its seq + 1) needs one subtraction.
  logic       request_pending_q;
  stats_req_t request_q;
  logic       target_live_q;
  seq_t       target_q;
  seq_t       target_before_q;
  seq_t       target;
  seq_t       idle_margin;
  seq_t       lookup_margin;
  logic       boundary_reached;
  logic       request_enter;
  seq_t       boundary_q;

  assign target = cmd_stats_cpl_valid ? cmd_stats_cpl_seq : cpl_target_q;
  assign idle_margin = next_seq_q - target_q;
  assign lookup_margin = result_stats_upd_q11.seq - target_before_q;
  assign boundary_reached = !target_live_q || (result_stats_upd_q11.valid ?
      !lookup_margin[SEQ_W-1] : !idle_margin[SEQ_W-1]);
  assign request_enter = request_pending_q && boundary_reached;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending_q <= 1'b0;
      target_live_q <= 1'b0;
    end else if (csr_stats_req_valid) begin
      request_pending_q <= 1'b1;
      target_live_q <= cmd_stats_cpl_valid || cpl_ahead_q;
    end else if (request_enter) begin
      request_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (csr_stats_req_valid) begin
      request_q <= csr_stats_req;
      target_q <= target;
      target_before_q <= target - seq_t'(1);
    end
    if (request_enter) begin
      boundary_q <= result_stats_upd_q11.valid ? lookup_next_seq : next_seq_q;
    end
  end

  // KINDS
  logic [NUM_CNT_KINDS-1:0]              kind_done;
  logic [NUM_CNT_KINDS-1:0]              kind_error;
  logic [NUM_CNT_KINDS-1:0][PKT_W-1:0]   kind_pkts;
  logic [NUM_CNT_KINDS-1:0][BYTE_W-1:0]  kind_bytes;
  logic [NUM_CNT_KINDS-1:0]              kind_inject_used;
  logic [NUM_CNT_KINDS-1:0][INDEX_W-1:0] kind_err_index;

  for (genvar kind = 0; kind < NUM_CNT_KINDS; kind++) begin : g_kind
    sol_stats_kind #(
        .KIND   (kind),
        .NUM_IDS(NUM_IDS),
        .PKT_W  (PKT_W),
        .BYTE_W (BYTE_W)
    ) u_kind (
        .clk            (clk),
        .rst_n          (rst_n),
        .update_valid   (result_stats_upd_q11.valid && result_stats_upd_q11.win[kind]),
        .update_index   (result_stats_upd_q11.id[kind][INDEX_W-1:0]),
        .update_len     (result_stats_upd_q11.len),
        .host_valid     (request_enter && request_q.kind == 1'(kind)),
        .host_index     (request_q.id[INDEX_W-1:0]),
        .host_clear     (request_q.clear),
        .host_clear_kind(request_q.clear_kind),
        .host_done      (kind_done[kind]),
        .host_error     (kind_error[kind]),
        .host_pkts      (kind_pkts[kind]),
        .host_bytes     (kind_bytes[kind]),
        .inject         (csr_stats_inject),
        .inject_used    (kind_inject_used[kind]),
        .uncorrectable  (stats_csr_uncorrectable[kind]),
        .err_index      (kind_err_index[kind])
    );

    assign stats_csr_err_index[kind] = cnt_id_t'(kind_err_index[kind]);
  end

  assign stats_csr_inject_used = |kind_inject_used;

  // RESPONSE
  logic response_kind;

  assign response_kind = kind_done[CNT_KIND_ACL];
  assign stats_csr_resp_valid = |kind_done;
  assign stats_csr_resp.error = kind_error[response_kind];
  assign stats_csr_resp.boundary = boundary_q;
  assign stats_csr_resp.pkts = CNT_PKT_W'(kind_pkts[response_kind]);
  assign stats_csr_resp.bytes = CNT_BYTE_W'(kind_bytes[response_kind]);

  // Ids above the counter index share a counter
  logic unused_id_bits;

  assign unused_id_bits = ^{result_stats_upd_q11.id, request_q.id};

endmodule
