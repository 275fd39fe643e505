module pnj_crc16 #(
    parameter int unsigned DataWidth = 8,
    parameter logic [15:0] Poly = 16'h1021
) (
    input  logic [         15:0] seed_i,
    input  logic [DataWidth-1:0] data_i,
    output logic [         15:0] crc_o
);

  localparam int unsigned CrcWidth = 16;
  localparam int unsigned TermWidth = DataWidth + CrcWidth;

  typedef logic [TermWidth-1:0] term_t;

  // Each crc bit is the xor of a fixed set of seed and data bits. The sets are found at elaboration
  // by running the bit-serial register on symbols, so the logic is one balanced xor tree per bit
  // rather than a chain of DataWidth steps.
  function automatic term_t [CrcWidth-1:0] crc_terms();
    term_t [CrcWidth-1:0] state;
    term_t feedback;
    for (int unsigned j = 0; j < CrcWidth; j++) begin
      state[j] = term_t'(1) << (DataWidth + j);
    end
    for (int i = DataWidth - 1; i >= 0; i--) begin
      feedback = state[CrcWidth-1] ^ (term_t'(1) << i);
      for (int unsigned j = CrcWidth - 1; j > 0; j--) begin
        state[j] = state[j-1] ^ (Poly[j] ? feedback : '0);
      end
      state[0] = Poly[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam term_t [CrcWidth-1:0] Terms = crc_terms();

  term_t message;

  assign message = {seed_i, data_i};

  for (genvar j = 0; j < CrcWidth; j++) begin : gen_bit
    assign crc_o[j] = ^(message & Terms[j]);
  end

endmodule
