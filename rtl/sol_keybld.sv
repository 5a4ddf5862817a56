// Lookup intake and the key pipeline up to the per-bank search keys.
module sol_keybld
  import sol_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            s_axis_req_tvalid,
    output logic                            s_axis_req_tready,
    input  logic           [     HDR_W-1:0] s_axis_req_tdata,
    input  logic           [REQ_USER_W-1:0] s_axis_req_tuser,
    input  profile_table_t                  csr_keybld_profiles,
    input  range_table_t                    csr_keybld_ranges,
    input  bank_map_t                       bankmap_keybld_map,
    output bank_keys_t                      keybld_bank_keys_q5,
    output lookup_meta_t                    keybld_result_meta_q5,
    output logic                            keybld_bankmap_valid_q4,
    output seq_t                            keybld_csr_next_seq
);

  localparam int ROUTE_SEGS = ROUTE_KEY_W / ROW_W;
  localparam int ACL_SEGS = ACL_KEY_W / ROW_W;

  typedef logic [HDR_BYTES-1:0][7:0] header_t;

  typedef struct packed {
    seq_t                 seq;
    logic [TAG_W-1:0]     tag;
    logic [PROFILE_W-1:0] profile_id;
    logic [PKT_LEN_W-1:0] pkt_len;
  } lookup_id_t;

  // Profile fields used after the profile read
  typedef struct packed {
    logic                                     route_en;
    logic                                     route_v6;
    logic                                     acl_en;
    logic                                     acl_v6;
    logic [HDR_OFFSET_W-1:0]                  vrf_offset;
    logic [HDR_OFFSET_W-1:0]                  addr_offset;
    logic [NEXT_HOP_W-1:0]                    default_next_hop;
    logic [ACTION_W-1:0]                      default_action;
    logic [ACL_KEY_BYTES-1:0][BYTE_SEL_W-1:0] acl_byte_sel;
  } lookup_profile_t;

  // Result fields, valid kept apart
  typedef struct packed {
    seq_t                  seq;
    logic [TAG_W-1:0]      tag;
    logic                  route_en;
    table_e                route_table;
    logic                  acl_en;
    table_e                acl_table;
    logic [NEXT_HOP_W-1:0] default_next_hop;
    logic [ACTION_W-1:0]   default_action;
    logic [PKT_LEN_W-1:0]  pkt_len;
  } lookup_info_t;

  typedef logic [MAX_GROUP-1:0][ROW_W-1:0] bank_lanes_t;

  // INTAKE AND VALID CHAIN
  logic req_ready_q;
  logic req_accept;
  seq_t seq_next_q;
  seq_t seq_plus_q;  // seq_next_q + 1
  (* keep *) logic [SEQ_W-1:0] seq_plus_next;
  logic lookup_valid_q1;
  logic lookup_valid_q2;
  logic lookup_valid_q3;
  logic lookup_valid_q4;
  logic lookup_valid_q5;

  assign req_accept = s_axis_req_tvalid && req_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= 1'b0;
    end else begin
      req_ready_q <= 1'b1;
    end
  end

  // The increment runs a cycle ahead in its own register, so that the
  // request valid only selects it. The sum is a kept wire, because synthesis
  // would otherwise take the valid in as the carry of the add.
  assign seq_plus_next = seq_plus_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= SEQ_START;
      seq_plus_q <= SEQ_START + 1'b1;
    end else if (req_accept) begin
      seq_next_q <= seq_plus_q;
      seq_plus_q <= seq_plus_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q1 <= 1'b0;
      lookup_valid_q2 <= 1'b0;
      lookup_valid_q3 <= 1'b0;
      lookup_valid_q4 <= 1'b0;
      lookup_valid_q5 <= 1'b0;
    end else begin
      lookup_valid_q1 <= req_accept;
      lookup_valid_q2 <= lookup_valid_q1;
      lookup_valid_q3 <= lookup_valid_q2;
      lookup_valid_q4 <= lookup_valid_q3;
      lookup_valid_q5 <= lookup_valid_q4;
    end
  end

  assign s_axis_req_tready = req_ready_q;
  assign keybld_csr_next_seq = seq_next_q;
  assign keybld_bankmap_valid_q4 = lookup_valid_q4;

  // STAGE 1 ACCEPT
  header_t    header_q1;
  lookup_id_t lookup_id_q1;

  always_ff @(posedge clk) begin
    if (req_accept) begin
      header_q1               <= s_axis_req_tdata;
      lookup_id_q1.seq        <= seq_next_q;
      lookup_id_q1.tag        <= s_axis_req_tuser[PROFILE_W+:TAG_W];
      lookup_id_q1.profile_id <= s_axis_req_tuser[PROFILE_W-1:0];
      lookup_id_q1.pkt_len    <= s_axis_req_tuser[PROFILE_W+TAG_W+:PKT_LEN_W];
    end
  end

  // STAGE 2 PROFILE READ
  profile_t                        profile_read;
  logic            [L4_PORT_W-1:0] src_port_read;
  logic            [L4_PORT_W-1:0] dst_port_read;
  header_t                         header_q2;
  lookup_id_t                      lookup_id_q2;
  lookup_profile_t                 lookup_profile_q2;
  logic            [L4_PORT_W-1:0] src_port_q2;
  logic            [L4_PORT_W-1:0] dst_port_q2;

  assign profile_read = csr_keybld_profiles[lookup_id_q1.profile_id];

  // Port fields at offset 31 take a zero low byte
  always_comb begin
    src_port_read[15:8] = header_q1[profile_read.src_port_offset];
    dst_port_read[15:8] = header_q1[profile_read.dst_port_offset];
    src_port_read[7:0]  = (&profile_read.src_port_offset) ? '0
        : header_q1[profile_read.src_port_offset+1'b1];
    dst_port_read[7:0]  = (&profile_read.dst_port_offset) ? '0
        : header_q1[profile_read.dst_port_offset+1'b1];
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q1) begin
      header_q2                          <= header_q1;
      lookup_id_q2                       <= lookup_id_q1;
      lookup_profile_q2.route_en         <= profile_read.route_en;
      lookup_profile_q2.route_v6         <= profile_read.route_v6;
      lookup_profile_q2.acl_en           <= profile_read.acl_en;
      lookup_profile_q2.acl_v6           <= profile_read.acl_v6;
      lookup_profile_q2.vrf_offset       <= profile_read.vrf_offset;
      lookup_profile_q2.addr_offset      <= profile_read.addr_offset;
      lookup_profile_q2.default_next_hop <= profile_read.default_next_hop;
      lookup_profile_q2.default_action   <= profile_read.default_action;
      lookup_profile_q2.acl_byte_sel     <= profile_read.acl_byte_sel;
      src_port_q2                        <= src_port_read;
      dst_port_q2                        <= dst_port_read;
    end
  end

  // STAGE 3 RANGE BITS
  logic            [NUM_RANGES-1:0] range_src_hit;
  logic            [NUM_RANGES-1:0] range_dst_hit;
  header_t                          header_q3;
  lookup_id_t                       lookup_id_q3;
  lookup_profile_t                  lookup_profile_q3;
  logic            [NUM_RANGES-1:0] src_range_q3;
  logic            [NUM_RANGES-1:0] dst_range_q3;

  sol_keybld_range u_range (
      .src_port_q2      (src_port_q2),
      .dst_port_q2      (dst_port_q2),
      .csr_keybld_ranges(csr_keybld_ranges),
      .range_src_hit    (range_src_hit),
      .range_dst_hit    (range_dst_hit)
  );

  always_ff @(posedge clk) begin
    if (lookup_valid_q2) begin
      header_q3         <= header_q2;
      lookup_id_q3      <= lookup_id_q2;
      lookup_profile_q3 <= lookup_profile_q2;
      src_range_q3      <= range_src_hit;
      dst_range_q3      <= range_dst_hit;
    end
  end

  // STAGE 4 KEYS
  logic         [ROUTE_KEY_W-1:0] xbar_route_key;
  logic         [  ACL_KEY_W-1:0] xbar_acl_key;
  logic         [ROUTE_KEY_W-1:0] route_key_q4;
  logic         [  ACL_KEY_W-1:0] acl_key_q4;
  lookup_info_t                   lookup_info_q4;

  sol_keybld_xbar u_xbar (
      .header_q3      (header_q3),
      .profile_id_q3  (lookup_id_q3.profile_id),
      .route_v6_q3    (lookup_profile_q3.route_v6),
      .vrf_offset_q3  (lookup_profile_q3.vrf_offset),
      .addr_offset_q3 (lookup_profile_q3.addr_offset),
      .acl_byte_sel_q3(lookup_profile_q3.acl_byte_sel),
      .src_range_q3   (src_range_q3),
      .dst_range_q3   (dst_range_q3),
      .xbar_route_key (xbar_route_key),
      .xbar_acl_key   (xbar_acl_key)
  );

  always_ff @(posedge clk) begin
    if (lookup_valid_q3) begin
      route_key_q4                    <= xbar_route_key;
      acl_key_q4                      <= xbar_acl_key;
      lookup_info_q4.seq              <= lookup_id_q3.seq;
      lookup_info_q4.tag              <= lookup_id_q3.tag;
      lookup_info_q4.route_en         <= lookup_profile_q3.route_en;
      lookup_info_q4.route_table      <= lookup_profile_q3.route_v6 ? TBL_R6 : TBL_R4;
      lookup_info_q4.acl_en           <= lookup_profile_q3.acl_en;
      lookup_info_q4.acl_table        <= lookup_profile_q3.acl_v6 ? TBL_A6 : TBL_A4;
      lookup_info_q4.default_next_hop <= lookup_profile_q3.default_next_hop;
      lookup_info_q4.default_action   <= lookup_profile_q3.default_action;
      lookup_info_q4.pkt_len          <= lookup_id_q3.pkt_len;
    end
  end

  // STAGE 5 BANK KEYS
  logic         [ROUTE_SEGS-1:0][ROW_W-1:0] route_seg;
  logic         [  ACL_SEGS-1:0][ROW_W-1:0] acl_seg;
  logic         [ NUM_BANKS-1:0]            bank_search;
  bank_lanes_t  [ NUM_BANKS-1:0]            bank_lanes;
  logic         [ NUM_BANKS-1:0]            bank_en_q5;
  bank_lanes_t  [ NUM_BANKS-1:0]            bank_lanes_q5;
  lookup_info_t                             lookup_info_q5;

  // Segment 0 is the most significant
  always_comb begin
    for (int j = 0; j < ROUTE_SEGS; j++) begin
      route_seg[j] = route_key_q4[ROUTE_KEY_W-1-ROW_W*j-:ROW_W];
    end
    for (int j = 0; j < ACL_SEGS; j++) begin
      acl_seg[j] = acl_key_q4[ACL_KEY_W-1-ROW_W*j-:ROW_W];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_search[b] = lookup_valid_q4 && bankmap_keybld_map[b].assigned
          && ((lookup_info_q4.route_en && bankmap_keybld_map[b].table_id == lookup_info_q4.route_table)
          || (lookup_info_q4.acl_en && bankmap_keybld_map[b].table_id == lookup_info_q4.acl_table));

      for (int j = 0; j < MAX_GROUP; j++) begin
        case (bankmap_keybld_map[b].table_id)
          TBL_R4:  bank_lanes[b][j] = route_seg[0];
          TBL_R6:  bank_lanes[b][j] = route_seg[j%2];
          TBL_A4:  bank_lanes[b][j] = acl_seg[j%2];
          default: bank_lanes[b][j] = acl_seg[j];
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en_q5 <= '0;
    end else begin
      bank_en_q5 <= bank_search;
    end
  end

  // Lanes of a bank that is not searched keep their old value to save power.
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_search[b]) begin
        bank_lanes_q5[b] <= bank_lanes[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_q4) begin
      lookup_info_q5 <= lookup_info_q4;
    end
  end

  // OUTPUTS
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      keybld_bank_keys_q5[b].en   = bank_en_q5[b];
      keybld_bank_keys_q5[b].lane = bank_lanes_q5[b];
    end

    keybld_result_meta_q5.valid            = lookup_valid_q5;
    keybld_result_meta_q5.seq              = lookup_info_q5.seq;
    keybld_result_meta_q5.tag              = lookup_info_q5.tag;
    keybld_result_meta_q5.route_en         = lookup_info_q5.route_en;
    keybld_result_meta_q5.route_table      = lookup_info_q5.route_table;
    keybld_result_meta_q5.acl_en           = lookup_info_q5.acl_en;
    keybld_result_meta_q5.acl_table        = lookup_info_q5.acl_table;
    keybld_result_meta_q5.default_next_hop = lookup_info_q5.default_next_hop;
    keybld_result_meta_q5.default_action   = lookup_info_q5.default_action;
    keybld_result_meta_q5.pkt_len          = lookup_info_q5.pkt_len;
  end

endmodule
