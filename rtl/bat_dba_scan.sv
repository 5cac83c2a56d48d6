// Allocator scan: demand and guaranteed parts of every LLID, one per cycle in rotation order.
module bat_dba_scan
  import bat_pkg::*;
  import bat_dba_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_sweep_busy,
    input llid_t i_sweep_addr,

    input logic         i_cfg_wr_valid,
    input llid_cfg_wr_t i_cfg_wr,

    // Pass start, in the boundary cycle
    input logic                     i_start,
    input llid_t                    i_first,
    input logic        [LLID_N-1:0] i_llid_registered,
    input logic        [LLID_N-1:0] i_llid_rate_1g,
    input logic        [LLID_N-1:0] i_llid_fec,
    // LASER_OFF + GUARD alone is left to the excess phase
    /* verilator lint_off UNUSEDSIGNAL */
    input pass_param_t              i_param,
    /* verilator lint_on UNUSEDSIGNAL */

    // Report table, read data one cycle after the read
    output logic         o_rpt_rd,
    output llid_t        o_rpt_llid,
    output logic         o_rpt_clear,
    input  logic  [31:0] i_rpt_bytes,
    input  logic         i_rpt_present,

    // Served LLIDs in rotation order
    output logic    o_add_valid,
    output served_t o_add,

    output logic         o_done,
    output scan_result_t o_result,
    output logic         o_overload,
    output llid_t        o_next_first
);

  localparam int SIZE_LATENCY = 11;  // bat_dba_size
  localparam int CFG_DATA_W = 2 * RATE_W + 1;
  localparam int LLID_CFG_EN = 31;
  localparam int LLID_CFG_MAX_LSB = 16;

  // READ CONTROL
  llid_t first_r;
  logic reading_r;
  llid_t rd_llid_r;
  logic rd_last;
  logic epoch_r;
  logic [LLID_N-1:0] registered_r;
  logic [1:0][LLID_N-1:0] pending_r;  // one flag per bank and LLID

  assign rd_last = rd_llid_r == first_r - 8'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      rd_llid_r <= '0;
      epoch_r   <= 1'b0;
    end else if (i_start) begin
      reading_r <= 1'b1;
      rd_llid_r <= i_first;
      epoch_r   <= !epoch_r;
    end else if (reading_r) begin
      reading_r <= !rd_last;
      rd_llid_r <= rd_llid_r + 8'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      registered_r <= '0;
    end else if (i_start) begin
      registered_r <= i_llid_registered;
    end
  end

  // PENDING CONFIGURATION
  // A host write goes to the bank of the current epoch. The epoch flips at each
  // boundary, and the pass reads only the other bank, so a write made during a
  // pass waits for the next one.
  logic [CFG_DATA_W-1:0] cfg_wr_data;
  logic [CFG_DATA_W-1:0] pend_rd_data;

  assign cfg_wr_data = {
    i_cfg_wr.data[LLID_CFG_EN], i_cfg_wr.data[LLID_CFG_MAX_LSB+:RATE_W], i_cfg_wr.data[RATE_W-1:0]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      if (reading_r) pending_r[!epoch_r][rd_llid_r] <= 1'b0;
      if (i_cfg_wr_valid) pending_r[epoch_r][i_cfg_wr.llid] <= 1'b1;
    end
  end

  bat_ram_2p #(
      .DEPTH(2 * LLID_N),
      .WIDTH(CFG_DATA_W)
  ) u_pend_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_rst_n && i_cfg_wr_valid),
      .i_wr_addr({epoch_r, i_cfg_wr.llid}),
      .i_wr_data(cfg_wr_data),
      .i_rd_en  (i_rst_n && reading_r),
      .i_rd_addr({!epoch_r, rd_llid_r}),
      .o_rd_data(pend_rd_data)
  );

  // STATE TABLES
  logic cfg_wr_en;
  llid_t cfg_wr_addr;
  cfg_entry_t cfg_wr_entry;
  cfg_entry_t cfg_rd_entry;
  logic acct_wr_en;
  llid_t acct_wr_addr;
  acct_entry_t acct_wr_entry;
  acct_entry_t acct_rd_entry;

  bat_ram_2p #(
      .DEPTH(LLID_N),
      .WIDTH($bits(cfg_entry_t))
  ) u_cfg_ram (
      .i_clk    (i_clk),
      .i_wr_en  (cfg_wr_en),
      .i_wr_addr(cfg_wr_addr),
      .i_wr_data(cfg_wr_entry),
      .i_rd_en  (i_rst_n && reading_r),
      .i_rd_addr(rd_llid_r),
      .o_rd_data(cfg_rd_entry)
  );

  bat_ram_2p #(
      .DEPTH(LLID_N),
      .WIDTH($bits(acct_entry_t))
  ) u_acct_ram (
      .i_clk    (i_clk),
      .i_wr_en  (acct_wr_en),
      .i_wr_addr(acct_wr_addr),
      .i_wr_data(acct_wr_entry),
      .i_rd_en  (i_rst_n && reading_r),
      .i_rd_addr(rd_llid_r),
      .o_rd_data(acct_rd_entry)
  );

  // The REPORT of an LLID not REGISTERED at the boundary is cleared as it is
  // read, so a REPORT taken after the read is kept for the next pass.
  assign o_rpt_rd    = reading_r;
  assign o_rpt_llid  = rd_llid_r;
  assign o_rpt_clear = reading_r && !registered_r[rd_llid_r];

  // STAGE 1: CONFIGURATION, WANTED BYTES AND AGE
  logic s1_valid_r;
  logic s1_last_r;
  llid_t s1_llid_r;
  logic s1_pending_r;
  logic s1_registered_r;
  logic s1_rate_1g_r;
  logic s1_fec_r;

  cfg_entry_t s1_cfg;
  logic [RATE_W-1:0] s1_guar_min;
  logic [BYTES_W-1:0] s1_max_bytes;
  logic s1_capped;
  logic [BYTES_W-1:0] s1_wanted;
  logic [STAMP_W-1:0] s1_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= reading_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_last_r       <= rd_last;
    s1_llid_r       <= rd_llid_r;
    s1_pending_r    <= pending_r[!epoch_r][rd_llid_r];
    s1_registered_r <= registered_r[rd_llid_r];
    s1_rate_1g_r    <= i_llid_rate_1g[rd_llid_r];
    s1_fec_r        <= i_llid_fec[rd_llid_r];
  end

  always_comb begin
    s1_cfg = cfg_rd_entry;
    if (s1_pending_r) {s1_cfg.admin_en, s1_cfg.max_rate, s1_cfg.guar_rate} = pend_rd_data;
    s1_cfg.elig  = s1_cfg.admin_en && s1_registered_r;
    s1_guar_min  = s1_cfg.guar_rate < s1_cfg.max_rate ? s1_cfg.guar_rate : s1_cfg.max_rate;
    s1_max_bytes = {s1_cfg.max_rate, RATE_SHIFT'(0)};
    s1_capped    = i_rpt_bytes > 32'(s1_max_bytes);
    s1_wanted    = '0;
    if (s1_cfg.elig && i_rpt_present)
      s1_wanted = s1_capped ? s1_max_bytes : i_rpt_bytes[BYTES_W-1:0];
    s1_age = i_param.now_unit - acct_rd_entry.stamp;
  end

  // STAGE 2: ENTITLEMENT, CREDIT CAP AND POLL
  logic s2_valid_r;
  logic s2_last_r;
  llid_t s2_llid_r;
  logic s2_rate_1g_r;
  logic s2_fec_r;
  cfg_entry_t s2_cfg_r;
  logic s2_was_elig_r;
  logic [BYTES_W-1:0] s2_guar_bytes_r;
  logic [BYTES_W-1:0] s2_wanted_r;
  logic [CREDIT_W-1:0] s2_credit_r;
  logic [STAMP_W-1:0] s2_stamp_r;
  logic [STAMP_W-1:0] s2_age_r;

  logic [CREDIT_W-1:0] s2_entitled;
  logic [CREDIT_W-1:0] s2_credit_cap;
  logic s2_poll;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_last_r       <= s1_last_r;
    s2_llid_r       <= s1_llid_r;
    s2_rate_1g_r    <= s1_rate_1g_r;
    s2_fec_r        <= s1_fec_r;
    s2_cfg_r        <= s1_cfg;
    s2_was_elig_r   <= cfg_rd_entry.elig;
    s2_guar_bytes_r <= {s1_guar_min, RATE_SHIFT'(0)};
    s2_wanted_r     <= s1_wanted;
    s2_credit_r     <= acct_rd_entry.credit;
    s2_stamp_r      <= acct_rd_entry.stamp;
    s2_age_r        <= s1_age;
  end

  assign s2_entitled = s2_credit_r + CREDIT_W'(s2_guar_bytes_r);
  assign s2_credit_cap = CREDIT_W'(s2_guar_bytes_r) + CREDIT_W'({s2_guar_bytes_r, 1'b0});
  assign s2_poll = !s2_was_elig_r || s2_age_r >= i_param.poll_units;

  // The applied configuration and this pass's eligibility go back at once
  always_comb begin
    cfg_wr_en    = i_rst_n && s2_valid_r;
    cfg_wr_addr  = s2_llid_r;
    cfg_wr_entry = s2_cfg_r;
    if (i_rst_n && i_sweep_busy) begin
      cfg_wr_en    = 1'b1;
      cfg_wr_addr  = i_sweep_addr;
      cfg_wr_entry = '0;
    end
  end

  // STAGE 3: WANTS, GUARANTEED BYTES AND KEPT CREDIT
  logic s3_valid_r;
  logic s3_last_r;
  llid_t s3_llid_r;
  logic s3_rate_1g_r;
  logic s3_fec_r;
  logic s3_wants_r;
  logic [BYTES_W-1:0] s3_wanted_r;
  logic [CREDIT_W-1:0] s3_entitled_r;
  logic [CREDIT_W-1:0] s3_credit_cap_r;
  logic [STAMP_W-1:0] s3_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_last_r       <= s2_last_r;
    s3_llid_r       <= s2_llid_r;
    s3_rate_1g_r    <= s2_rate_1g_r;
    s3_fec_r        <= s2_fec_r;
    s3_wants_r      <= s2_cfg_r.elig && (s2_wanted_r != '0 || s2_poll);
    s3_wanted_r     <= s2_wanted_r;
    s3_entitled_r   <= s2_entitled;
    s3_credit_cap_r <= s2_credit_cap;
    s3_stamp_r      <= s2_stamp_r;
  end

  // STAGE 4: SIZING
  typedef struct packed {
    logic                last;
    llid_t               llid;
    logic                rate_1g;
    logic                fec;
    logic                wants;
    logic [CREDIT_W-1:0] keep;     // credit if left out
    logic [STAMP_W-1:0]  stamp;
  } side_t;

  logic s4_valid_r;
  side_t s4_side_r;
  logic [BYTES_W-1:0] s4_guar_r;
  logic [BYTES_W-1:0] s4_wanted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_side_r.last <= s3_last_r;
    s4_side_r.llid <= s3_llid_r;
    s4_side_r.rate_1g <= s3_rate_1g_r;
    s4_side_r.fec <= s3_fec_r;
    s4_side_r.wants <= s3_wants_r;
    s4_side_r.keep <= s3_entitled_r < s3_credit_cap_r ? s3_entitled_r : s3_credit_cap_r;
    s4_side_r.stamp <= s3_stamp_r;
    s4_wanted_r <= s3_wanted_r;
    s4_guar_r <= CREDIT_W'(s3_wanted_r) < s3_entitled_r ? s3_wanted_r : s3_entitled_r[BYTES_W-1:0];
  end

  logic foot_guar_valid;
  logic [FOOT_W-1:0] foot_guar;
  logic foot_wanted_valid;
  logic [FOOT_W-1:0] foot_wanted;

  bat_dba_size u_size_guar (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (s4_valid_r),
      .i_bytes    (s4_guar_r),
      .i_rate_1g  (s4_side_r.rate_1g),
      .i_fec      (s4_side_r.fec),
      .i_lostog   (i_param.lostog),
      .i_lostog_1g(i_param.lostog_1g),
      .o_valid    (foot_guar_valid),
      .o_foot     (foot_guar)
  );

  bat_dba_size u_size_wanted (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (s4_valid_r),
      .i_bytes    (s4_wanted_r),
      .i_rate_1g  (s4_side_r.rate_1g),
      .i_fec      (s4_side_r.fec),
      .i_lostog   (i_param.lostog),
      .i_lostog_1g(i_param.lostog_1g),
      .o_valid    (foot_wanted_valid),
      .o_foot     (foot_wanted)
  );

  side_t side_dly_r[SIZE_LATENCY];

  always_ff @(posedge i_clk) begin
    side_dly_r[0] <= s4_side_r;
    for (int i = 1; i < SIZE_LATENCY; i++) side_dly_r[i] <= side_dly_r[i-1];
  end

  // STAGE 5: GUARANTEED DECISION
  // The first LLID that wants a grant is served with the whole capacity when
  // its guaranteed footprint does not fit, provided a REPORT-only grant does.
  // That trim is an overload as well.
  side_t dec;
  logic dec_valid;
  logic want_seen_r;
  logic [CAP_W-1:0] left_r;
  logic [CAP_W-1:0] left_now;
  logic signed [FOOT_W+1:0] left_after;
  logic fits;
  logic first_fits;
  logic served;
  logic trimmed;
  logic left_out;
  logic left_seen_r;
  logic overload_r;
  llid_t first_left_r;

  assign dec = side_dly_r[SIZE_LATENCY-1];
  assign dec_valid = foot_guar_valid;
  assign left_now = want_seen_r ? left_r : i_param.cap;
  assign left_after = (FOOT_W + 2)'(left_now) - (FOOT_W + 2)'(foot_guar);
  assign fits = left_after >= 0;
  // A 1G LLID's REPORT-only footprint is F1(0)
  always_comb begin
    if (!dec.rate_1g) first_fits = i_param.cap_fits_f0;
    else first_fits = i_param.cap_fits_f0_1g[dec.fec];
  end

  assign served   = dec_valid && dec.wants && (fits || (!want_seen_r && first_fits));
  assign trimmed  = served && !fits;
  assign left_out = dec_valid && dec.wants && !served;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      want_seen_r  <= 1'b0;
      left_r       <= '0;
      left_seen_r  <= 1'b0;
      overload_r   <= 1'b0;
      first_left_r <= '0;
      first_r      <= '0;
    end else if (i_start) begin
      want_seen_r <= 1'b0;
      left_seen_r <= 1'b0;
      overload_r  <= 1'b0;
      first_r     <= i_first;
    end else if (dec_valid && dec.wants) begin
      want_seen_r <= 1'b1;
      if (served) left_r <= fits ? left_after[CAP_W-1:0] : '0;
      else left_r <= left_now;
      if (left_out && !left_seen_r) first_left_r <= dec.llid;
      if (left_out) left_seen_r <= 1'b1;
      if (left_out || trimmed) overload_r <= 1'b1;
    end
  end

  always_comb begin
    acct_wr_en           = i_rst_n && dec_valid;
    acct_wr_addr         = dec.llid;
    acct_wr_entry.credit = left_out ? dec.keep : '0;
    acct_wr_entry.stamp  = served ? i_param.now_unit : dec.stamp;
    if (i_rst_n && i_sweep_busy) begin
      acct_wr_en    = 1'b1;
      acct_wr_addr  = i_sweep_addr;
      acct_wr_entry = '0;
    end
  end

  // STAGE 6: SERVED LIST
  logic s6_valid_r;
  logic s6_served_r;
  logic s6_last_r;
  llid_t s6_llid_r;
  logic s6_rate_1g_r;
  logic [CAP_W-1:0] s6_foot_r;
  logic [FOOT_W-1:0] s6_foot_wanted_r;
  logic [FOOT_W-1:0] s6_unmet;
  logic [COUNT_W-1:0] served_count_r;
  logic [COUNT_W-1:0] needy_count_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r  <= 1'b0;
      s6_served_r <= 1'b0;
    end else begin
      s6_valid_r  <= dec_valid;
      s6_served_r <= served;
    end
  end

  always_ff @(posedge i_clk) begin
    s6_last_r        <= dec.last;
    s6_llid_r        <= dec.llid;
    s6_rate_1g_r     <= dec.rate_1g;
    s6_foot_r        <= fits ? foot_guar[CAP_W-1:0] : left_now;
    s6_foot_wanted_r <= foot_wanted;
  end

  assign s6_unmet = s6_foot_wanted_r - FOOT_W'(s6_foot_r);

  assign o_add_valid = s6_served_r;
  assign o_add.llid = s6_llid_r;
  assign o_add.rate_1g = s6_rate_1g_r;
  assign o_add.foot = s6_foot_r;
  assign o_add.unmet = s6_unmet;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_count_r <= '0;
      needy_count_r  <= '0;
      done_r         <= 1'b0;
    end else begin
      if (i_start) begin
        served_count_r <= '0;
        needy_count_r  <= '0;
      end else if (s6_served_r) begin
        served_count_r <= served_count_r + 1'b1;
        needy_count_r  <= needy_count_r + COUNT_W'(s6_unmet != '0);
      end
      done_r <= s6_valid_r && s6_last_r;
    end
  end

  assign o_done = done_r;
  assign o_result.served = served_count_r;
  assign o_result.needy = needy_count_r;
  assign o_result.left = want_seen_r ? left_r : i_param.cap;
  assign o_overload = overload_r;
  assign o_next_first = left_seen_r ? first_left_r : first_r + 8'd1;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !reading_r && !s1_valid_r && !s2_valid_r && !s3_valid_r && !s4_valid_r
      && !foot_guar_valid && !s6_valid_r)
  else $error("bat_dba_scan: pass started over a running scan");

  a_no_pass_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_busy |-> !reading_r && !dec_valid)
  else $error("bat_dba_scan: pass during the sweep");

  a_sizes_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) foot_guar_valid == foot_wanted_valid)
  else $error("bat_dba_scan: footprints out of step");

  a_guar_within_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      foot_guar_valid |-> foot_guar <= foot_wanted)
  else $error("bat_dba_scan: guaranteed footprint above the wanted one");

  a_foot_within_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      served |-> (fits ? 32'(foot_guar) : 32'(left_now)) <= 32'(left_now))
  else $error("bat_dba_scan: served footprint past the capacity left");

  a_left_within_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) want_seen_r |-> left_r <= i_param.cap)
  else $error("bat_dba_scan: capacity left grew past the capacity");

  a_credit_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r |-> s3_credit_cap_r <= CREDIT_W'(3 * (2 ** RATE_W - 1) * (2 ** RATE_SHIFT)))
  else $error("bat_dba_scan: credit cap past its width");

  a_list_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) served_count_r <= COUNT_W'(LLID_N))
  else $error("bat_dba_scan: more served LLIDs than LLIDs");
`endif

endmodule
