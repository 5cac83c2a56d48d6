// Cover points of the test plan for the allocator, in the builds that contain it.

module bat_cover_dba
  import bat_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       o_req_valid,
    input grant_req_t o_req,
    input logic       i_req_ready,
    input logic       o_overload
);

  c_dba_overload :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overload);

  // The first half of a grant split at the 16-bit length is taken
  c_dba_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid && i_req_ready && !o_req.last);

endmodule

// The points of the allocator's phases read the named pipeline signals of its
// submodules, because the rules they cover are decided inside a pass.
module bat_cover_dba_rpt
  import bat_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_sweep_busy,
    input logic       i_rd,
    input llid_t      i_rd_llid,
    input logic       fifo_valid,
    input report_wr_t head
);

  // A queued REPORT waits because the scan reads its LLID in this cycle
  c_dba_report_meets_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_valid && !i_sweep_busy && i_rd && i_rd_llid == head.llid);

endmodule

module bat_cover_dba_scan
  import bat_pkg::*;
  import bat_dba_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input pass_param_t                i_param,
    input logic                       s2_valid_r,
    input cfg_entry_t                 s2_cfg_r,
    input logic                       s2_was_elig_r,
    input logic        [ BYTES_W-1:0] s2_wanted_r,
    input logic        [CREDIT_W-1:0] s2_credit_r,
    input logic        [ STAMP_W-1:0] s2_age_r,
    input logic                       trimmed
);

  localparam int CLAMP_UNITS = 16382;  // (2^27 - 2^14) >> 13

  logic polled_by_age;

  // Eligible in the last pass, nothing wanted, and its age at the threshold
  assign polled_by_age = s2_valid_r && s2_cfg_r.elig && s2_was_elig_r && s2_wanted_r == '0
      && s2_age_r >= i_param.poll_units;

  // An eligible LLID enters the pass with credit kept from one that left it out
  c_dba_credit_carried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r && s2_cfg_r.elig && s2_credit_r != '0);

  // The first LLID that wants a grant is served with the whole capacity K
  c_dba_first_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) trimmed);

  c_dba_poll_age :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) polled_by_age);

  c_dba_poll_clamp :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      polled_by_age && i_param.poll_units == POLL_W'(CLAMP_UNITS));

endmodule

module bat_cover_dba_excess
  import bat_pkg::*;
  import bat_dba_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [      2:0] round_r,
    input logic             r3_valid_r,
    input logic [CAP_W-1:0] r3_give_r,
    input logic             g2_valid_r,
    input logic [CAP_W-1:0] g2_give_r
);

  // EXCESS ROUNDS
  // A round counts when it gives a served LLID part of its share
  c_dba_round1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r3_valid_r && r3_give_r != '0 && round_r == 3'd1);

  c_dba_round2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r3_valid_r && r3_give_r != '0 && round_r == 3'd2);

  c_dba_round3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r3_valid_r && r3_give_r != '0 && round_r == 3'd3);

  c_dba_round4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r3_valid_r && r3_give_r != '0 && round_r == 3'd4);

  c_dba_remainder :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) g2_valid_r && g2_give_r != '0);

endmodule

// BINDS
bind bat_dba bat_cover_dba u_cover_dba (.*);
bind bat_dba_rpt bat_cover_dba_rpt u_cover_dba_rpt (.*);
bind bat_dba_scan bat_cover_dba_scan u_cover_dba_scan (.*);
bind bat_dba_excess bat_cover_dba_excess u_cover_dba_excess (.*);
