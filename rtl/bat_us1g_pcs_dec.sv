// 8b/10b table lookup in both columns for the 1.25 Gb/s receiver.
module bat_us1g_pcs_dec
  import bat_pkg::*;
  import bat_us1g_pkg::*;
(
    input us1g_cg_t [CG_PER_CYCLE-1:0] i_cg,

    output us1g_dec_t [CG_PER_CYCLE-1:0] o_dec
);

  localparam logic [1023:0][DEC_W-1:0] DECODE = cg_decode_table();
  localparam logic [START_UI-1:0] PLAIN_START = start_pattern(1'b0);
  localparam logic [START_UI-1:0] FEC_START = start_pattern(1'b1);
  localparam logic [2*CG_W-1:0] TERM_EXTEND = term_pattern();

  localparam logic [CG_W-1:0] S_N = PLAIN_START[CG_W-1:0];
  localparam logic [CG_W-1:0] SF_N = FEC_START[CG_W-1:0];
  localparam logic [CG_W-1:0] D21_2 = PLAIN_START[2*CG_W-1:CG_W];
  localparam logic [CG_W-1:0] D21_6 = PLAIN_START[3*CG_W-1:2*CG_W];
  localparam logic [CG_W-1:0] T_N = TERM_EXTEND[CG_W-1:0];
  localparam logic [CG_W-1:0] R_N = TERM_EXTEND[2*CG_W-1:CG_W];

  function automatic logic [DIST_W-1:0] start_dist(input logic [CG_W-1:0] a,
                                                   input logic [CG_W-1:0] b);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < CG_W; i++) count += 4'(a[i] ^ b[i]);
    return count > 4'd4 ? DIST_W'(4) : DIST_W'(count);
  endfunction

  function automatic logic [TERM_DIST_W-1:0] term_dist(input logic [CG_W-1:0] a,
                                                       input logic [CG_W-1:0] b);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < CG_W; i++) count += 4'(a[i] ^ b[i]);
    return count > 4'd2 ? TERM_DIST_W'(2) : TERM_DIST_W'(count);
  endfunction

  always_comb begin
    logic [DEC_W-1:0] entry;
    logic [ CG_W-1:0] raw;
    for (int i = 0; i < CG_PER_CYCLE; i++) begin
      raw = i_cg[i].raw;
      entry = DECODE[raw];
      o_dec[i].valid = i_cg[i].valid;
      o_dec[i].even = i_cg[i].even;
      o_dec[i].burst = i_cg[i].burst;
      o_dec[i].rel = i_cg[i].rel;
      o_dec[i].ok_n = entry[10];
      o_dec[i].ok_p = entry[9];
      o_dec[i].special = entry[8];
      o_dec[i].value = entry[7:0];
      o_dec[i].rd_n = cg_rd(raw, 1'b0);
      o_dec[i].rd_p = cg_rd(raw, 1'b1);
      o_dec[i].comma = entry[8] && entry[7:0] == K28_5;

      // Distances for the start and end patterns
      o_dec[i].d_start = start_dist(raw, S_N);
      o_dec[i].d_fstart = start_dist(raw, SF_N);
      o_dec[i].d_d212 = start_dist(raw, D21_2);
      o_dec[i].d_d216 = start_dist(raw, D21_6);
      o_dec[i].d_term_n = term_dist(raw, T_N);
      o_dec[i].d_term_p = term_dist(raw, ~T_N);
      o_dec[i].d_ext_n = term_dist(raw, R_N);
      o_dec[i].d_ext_p = term_dist(raw, ~R_N);
    end
  end

endmodule
