// Ethernet CRC-32 over a fixed number of bytes as one XOR tree per state bit.
module bat_ds_mac_crc #(
    parameter int BYTES = 16
) (
    input  logic [       31:0] i_crc,
    input  logic [8*BYTES-1:0] i_data,  // byte 0 in [7:0], least significant bit first
    output logic [       31:0] o_crc
);

  localparam int DATA_W = 8 * BYTES;
  localparam int IN_W = 32 + DATA_W;
  localparam logic [31:0] POLY = 32'hEDB88320;  // reflected

  typedef logic [IN_W-1:0] row_t;
  typedef row_t [31:0] matrix_t;

  // Runs the serial CRC on symbolic inputs: row i is the set of inputs whose
  // parity gives state bit i. The state is in [31:0] and the data above it.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    row_t    feedback;
    for (int i = 0; i < 32; i++) begin
      state[i] = '0;
      state[i][i] = 1'b1;
    end
    for (int j = 0; j < DATA_W; j++) begin
      feedback = state[0];
      feedback[32+j] = ~feedback[32+j];
      for (int i = 0; i < 31; i++) state[i] = state[i+1] ^ (POLY[i] ? feedback : '0);
      state[31] = feedback;
    end
    return state;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();

  row_t inputs;

  assign inputs = {i_data, i_crc};

  always_comb begin
    for (int i = 0; i < 32; i++) o_crc[i] = ^(inputs & MATRIX[i]);
  end

endmodule
