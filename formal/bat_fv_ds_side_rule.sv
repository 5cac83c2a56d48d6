// MAC Control's sideband rule on the link from the downstream MAC to the PCS.
module bat_fv_ds_side_rule
  import bat_pkg::*;
#(
    parameter bit ASSUME = 1'b0,  // formal only: assume the rule instead of checking it
    localparam int POS_W = 5,
    localparam int DEFICIT_W = 7,
    localparam int BOUND_W = 6
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_sweep_busy,
    input xgmii_blk_t [SLOTS-1:0] i_xgmii,
    input ds_side_t   [SLOTS-1:0] i_side,

    output logic                              o_live,
    output logic [  SLOTS-1:0]                o_idle,
    output logic [  SLOTS-1:0]                o_keep,
    output logic [  SLOTS-1:0][    POS_W-1:0] o_pos,            // before the block
    output logic [  SLOTS-1:0][DEFICIT_W-1:0] o_deficit,        // before the block
    output logic [  SLOTS-1:0][DEFICIT_W-1:0] o_deficit_after,
    output logic                              o_framed_r,       // an /S/ has been seen
    output logic [BOUND_W-1:0]                o_bound_r         // bound of the latest /S/
);

  localparam logic [POS_W-1:0] POS_LAST_DATA = POS_W'(CW_DATA - 1);
  localparam logic [BOUND_W-1:0] BOUND_MAX = BOUND_W'(40);  // 10 codewords of parity

  // CODEWORD MIRROR
  // The stream counts from the first cycle after the sweep. Slot 0 goes first:
  // an all-idle block meeting a deficit is deleted, any other block takes the
  // next data position, and the 27th adds the codeword's parity to the deficit.
  logic [POS_W-1:0] pos_r;
  logic [DEFICIT_W-1:0] deficit_r;
  logic [POS_W-1:0] pos_next;

  assign o_live = i_rst_n && !i_sweep_busy;

  always_comb begin
    logic [POS_W-1:0] pos;
    logic [DEFICIT_W-1:0] deficit;
    pos = o_live ? pos_r : '0;
    deficit = o_live ? deficit_r : '0;
    for (int s = 0; s < SLOTS; s++) begin
      o_idle[s] = i_xgmii[s].ctrl == '1 && i_xgmii[s].data == {8{XC_IDLE}};
      o_pos[s] = pos;
      o_deficit[s] = deficit;
      o_keep[s] = !(o_idle[s] && deficit != '0);
      if (!o_keep[s]) begin
        deficit = deficit - 1'b1;
      end else if (pos == POS_LAST_DATA) begin
        pos = '0;
        deficit = deficit + DEFICIT_W'(CW_PAR);
      end else begin
        pos = pos + 1'b1;
      end
      o_deficit_after[s] = deficit;
    end
    pos_next = pos;
  end

  always_ff @(posedge i_clk) begin
    if (!o_live) begin
      pos_r     <= '0;
      deficit_r <= '0;
    end else begin
      pos_r     <= pos_next;
      deficit_r <= o_deficit_after[SLOTS-1];
    end
  end

  // LATEST BOUND
  logic [SLOTS-1:0] framed;
  logic [SLOTS-1:0][BOUND_W-1:0] bound;

  always_comb begin
    logic seen;
    logic [BOUND_W-1:0] latest;
    seen   = o_framed_r;
    latest = o_bound_r;
    for (int s = 0; s < SLOTS; s++) begin
      if (o_live && i_side[s].sop) begin
        seen   = 1'b1;
        latest = i_side[s].bound;
      end
      framed[s] = seen;
      bound[s]  = latest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_framed_r <= 1'b0;
      o_bound_r  <= '0;
    end else begin
      o_framed_r <= framed[SLOTS-1];
      o_bound_r  <= bound[SLOTS-1];
    end
  end

  // RULE
  // An /S/ block leaves with a zero deficit at its predicted position and a
  // bound of at most 40. Until the next /S/ the deficit stays within that
  // bound, and before the first /S/ only idle blocks are sent.
  logic [SLOTS-1:0] sop_in_sweep;
  logic [SLOTS-1:0] sop_ok;
  logic [SLOTS-1:0] deficit_ok;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      sop_in_sweep[s] = i_rst_n && i_sweep_busy && i_side[s].sop;
      sop_ok[s] = !(o_live && i_side[s].sop) || (o_deficit[s] == '0 && i_side[s].phase == o_pos[s]
          && i_side[s].bound <= BOUND_MAX);
      deficit_ok[s] = !o_live || (framed[s] ? DEFICIT_W'(bound[s]) >= o_deficit_after[s] : o_idle[s]);
    end
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      if (ASSUME) begin
        assume (sop_in_sweep == '0);
        assume (&sop_ok);
        assume (&deficit_ok);
      end else begin
        a_no_sop_in_sweep : assert (sop_in_sweep == '0);
        a_sop : assert (&sop_ok);
        a_deficit_bound : assert (&deficit_ok);
      end
    end
  end
`else
  a_no_sop_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sop_in_sweep == '0)
  else $error("side rule: /S/ sideband during the sweep");

  a_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &sop_ok)
  else
    $error(
        "side rule: /S/ with deficit %0d at position %0d, sideband %p", o_deficit, o_pos, i_side
    );

  a_deficit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &deficit_ok)
  else $error("side rule: deficit %0d past bound %0d", o_deficit_after, bound);
`endif

endmodule
