// SECDED (72,64) decoder
module sch_fau_secded_dec (
    code,
    data,
    corrected,
    uncorrectable
);

  localparam integer DATA_W = 64;
  localparam integer CHECK_W = 8;
  localparam integer CODE_W = DATA_W + CHECK_W;

  // Same rows as the encoder
  localparam [DATA_W*CHECK_W-1:0] ROWS = {
    64'hf8ed348d221a4420,
    64'h7cdaaa4a91152210,
    64'h3eb65926488c9108,
    64'h1f71c711c4438884,
    64'h8f0fc0f03c207842,
    64'hc7003ff003e007c1,
    64'he300000fffe0003f,
    64'hf1000000001fffff
  };

  input wire [CODE_W-1:0] code;
  output reg [DATA_W-1:0] data;
  output reg corrected;
  output reg uncorrectable;

  reg [CHECK_W-1:0] syndrome;
  reg [CHECK_W-1:0] column;
  reg [DATA_W-1:0] flip;
  integer r;
  integer i;

  // Compute syndrome
  always @* begin
    for (r = 0; r < CHECK_W; r = r + 1) begin
      syndrome[r] = (^(code[DATA_W-1:0] & ROWS[r*DATA_W+:DATA_W])) ^ code[DATA_W+r];
    end
  end

  // Locate a single data bit error
  always @* begin
    for (i = 0; i < DATA_W; i = i + 1) begin
      for (r = 0; r < CHECK_W; r = r + 1) begin
        column[r] = ROWS[r*DATA_W+i];
      end
      flip[i] = (syndrome == column);
    end
  end

  // Classify and correct. An odd syndrome that matches no column is an
  // uncorrectable multi-bit error, as is any even nonzero syndrome.
  always @* begin
    data = code[DATA_W-1:0] ^ flip;
    corrected = 1'b0;
    uncorrectable = 1'b0;
    if (syndrome != {CHECK_W{1'b0}}) begin
      if (^syndrome && ((|flip) || ((syndrome & (syndrome - 1'b1)) == {CHECK_W{1'b0}}))) begin
        corrected = 1'b1;
      end else begin
        uncorrectable = 1'b1;
      end
    end
  end

endmodule
