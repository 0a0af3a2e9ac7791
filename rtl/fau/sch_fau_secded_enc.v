// SECDED (72,64) encoder
module sch_fau_secded_enc (
    data,
    code
);

  localparam integer DATA_W = 64;
  localparam integer CHECK_W = 8;
  localparam integer CODE_W = DATA_W + CHECK_W;

  // Hsiao rows: every data column has odd weight, 56 of weight three and 8 of
  // weight five, so every row covers 26 data bits.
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

  input wire [DATA_W-1:0] data;
  output wire [CODE_W-1:0] code;

  reg [CHECK_W-1:0] check;
  integer r;

  always @* begin
    for (r = 0; r < CHECK_W; r = r + 1) begin
      check[r] = ^(data & ROWS[r*DATA_W+:DATA_W]);
    end
  end

  assign code = {check, data};

endmodule
