// CRC-32 linear maps
//
// Included inside module bodies. The reflected CRC-32 is linear in the pair
// (state, message), so each step below is a constant matrix built at
// elaboration and applied as an XOR of selected columns.

// Build the matrix that advances a state over zero bits
function automatic [1023:0] sch_crc_adv_matrix;
  input integer nbits;
  integer column;
  integer step;
  reg [31:0] state;
  begin
    sch_crc_adv_matrix = {1024{1'b0}};
    for (column = 0; column < 32; column = column + 1) begin
      state = 32'd1 << column;
      for (step = 0; step < 512; step = step + 1) begin
        if (step < nbits) begin
          state = state[0] ? ((state >> 1) ^ SCH_CRC_POLY_REFLECTED) : (state >> 1);
        end
      end
      sch_crc_adv_matrix[32*column+:32] = state;
    end
  end
endfunction

// Build the matrix that maps message bits to a state from zero
function automatic [4095:0] sch_crc_data_matrix;
  input integer nbits;
  integer column;
  integer step;
  reg [31:0] state;
  begin
    sch_crc_data_matrix = {4096{1'b0}};
    for (column = 0; column < 128; column = column + 1) begin
      if (column < nbits) begin
        state = 32'd0;
        for (step = 0; step < 128; step = step + 1) begin
          if (step < nbits) begin
            if ((state[0] ^ (step == column)) != 1'b0) begin
              state = (state >> 1) ^ SCH_CRC_POLY_REFLECTED;
            end else begin
              state = state >> 1;
            end
          end
        end
        sch_crc_data_matrix[32*column+:32] = state;
      end
    end
  end
endfunction

// Apply an advance matrix to a state
function automatic [31:0] sch_crc_adv_apply;
  input [1023:0] matrix;
  input [31:0] state;
  integer column;
  begin
    sch_crc_adv_apply = 32'd0;
    for (column = 0; column < 32; column = column + 1) begin
      if (state[column]) begin
        sch_crc_adv_apply = sch_crc_adv_apply ^ matrix[32*column+:32];
      end
    end
  end
endfunction

// Apply a message matrix to up to 128 message bits
function automatic [31:0] sch_crc_data_apply;
  input [4095:0] matrix;
  input [127:0] data;
  integer column;
  begin
    sch_crc_data_apply = 32'd0;
    for (column = 0; column < 128; column = column + 1) begin
      if (data[column]) begin
        sch_crc_data_apply = sch_crc_data_apply ^ matrix[32*column+:32];
      end
    end
  end
endfunction
