// 64B/66B encoder for one XGMII block, 10GBASE-R block types.
module bat_ds_pcs_enc
  import bat_pkg::*;
(
    input  xgmii_blk_t             i_xgmii,
    output logic       [BLK_W-1:0] o_blk,
    output logic                   o_idle,   // all eight lanes /I/
    output logic                   o_start
);

  localparam int LANES = 8;
  localparam int CODE_W = 7;  // control code field of a control block

  localparam logic [7:0] BT_CTRL = 8'h1E;
  localparam logic [7:0] BT_START0 = 8'h78;
  localparam logic [7:0] BT_START4 = 8'h33;
  localparam logic [CODE_W-1:0] CC_IDLE = 7'h00;
  localparam logic [CODE_W-1:0] CC_ERROR = 7'h1E;

  localparam logic [LANES-1:0][7:0] BT_TERM = {
    8'hFF, 8'hE1, 8'hD2, 8'hCC, 8'hB4, 8'hAA, 8'h99, 8'h87
  };

  localparam logic [63:0] ERROR_PAYLOAD = {{LANES{CC_ERROR}}, BT_CTRL};

  logic [LANES-1:0][7:0] lane;
  logic [LANES-1:0] ctrl;
  logic [LANES-1:0] is_idle;
  logic [LANES-1:0] is_error;
  logic [LANES-1:0] is_fill;  // /I/ or /E/, the only codes a control field carries
  logic [LANES-1:0][CODE_W-1:0] code;
  logic [LANES-1:0] term_ok;
  logic [63:0] payload;
  logic ctrl_block;
  logic start0_ok;
  logic start4_ok;
  logic all_fill;

  assign lane = i_xgmii.data;
  assign ctrl = i_xgmii.ctrl;

  // LANE CLASSES
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      is_idle[i]  = ctrl[i] && lane[i] == XC_IDLE;
      is_error[i] = ctrl[i] && lane[i] == XC_ERROR;
      is_fill[i]  = is_idle[i] || is_error[i];
      code[i]     = is_idle[i] ? CC_IDLE : CC_ERROR;
    end
  end

  assign all_fill  = &is_fill;
  assign start0_ok = ctrl == 8'h01 && lane[0] == XC_START;
  assign start4_ok = ctrl == 8'h1F && lane[4] == XC_START && &is_fill[3:0];

  // Terminate in lane k: data below k, /T/ in k, /I/ or /E/ above k
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      term_ok[k] = ctrl[k] && lane[k] == XC_TERM;
      for (int i = 0; i < k; i++) if (ctrl[i]) term_ok[k] = 1'b0;
      for (int i = k + 1; i < LANES; i++) if (!is_fill[i]) term_ok[k] = 1'b0;
    end
  end

  // PAYLOAD
  // Control field of lane j sits at payload bit 8 + 7j in every block type
  // that carries it, and data bytes of a terminate block start at bit 8.
  always_comb begin
    ctrl_block = 1'b1;
    payload = ERROR_PAYLOAD;
    if (ctrl == '0) begin
      ctrl_block = 1'b0;
      payload = i_xgmii.data;
    end else if (all_fill) begin
      payload = {code, BT_CTRL};
    end else if (start0_ok) begin
      payload = {i_xgmii.data[63:8], BT_START0};
    end else if (start4_ok) begin
      payload = {i_xgmii.data[63:40], 4'h0, code[3], code[2], code[1], code[0], BT_START4};
    end else begin
      for (int k = 0; k < LANES; k++) begin
        if (term_ok[k]) begin
          payload = '0;
          payload[7:0] = BT_TERM[k];
          for (int i = 0; i < k; i++) payload[8+8*i+:8] = lane[i];
          for (int j = k + 1; j < LANES; j++) payload[8+CODE_W*j+:CODE_W] = code[j];
        end
      end
    end
  end

  assign o_blk   = {payload, ctrl_block ? SH_CTRL : SH_DATA};
  assign o_idle  = &is_idle;
  assign o_start = start0_ok || start4_ok;

endmodule
