// Hash reference model
package sch_hash_ref_pkg;

  localparam int INLINE_SLOTS = 4;
  localparam int POINTER_SLOTS = 8;

  typedef struct packed {
    bit [31:0] h1;
    bit [31:0] h2;
    bit [29:0] primary;
    bit [29:0] alternate;
    bit [15:0] tag;
  } key_hash_t;

  typedef struct packed {
    bit [7:0]   check;
    bit [239:0] other;
    bit [127:0] tag;
  } bucket_hash_t;

  bit [31:0] crc_table[256];
  bit [7:0] sbox[256];
  bit tables_built;

  // Build the byte-wise CRC table and the AES S-box
  function automatic void build_tables();
    bit [ 7:0] p;
    bit [ 7:0] q;
    bit [ 7:0] affine;
    bit [31:0] value;

    if (tables_built) return;
    for (int n = 0; n < 256; n++) begin
      value = n;
      for (int k = 0; k < 8; k++) value = value[0] ? (value >> 1) ^ 32'hEDB88320 : value >> 1;
      crc_table[n] = value;
    end

    // Walk GF(2^8) with generator 3, q tracking the inverse of p
    p = 1;
    q = 1;
    do begin
      p = p ^ (p << 1) ^ (p[7] ? 8'h1B : 8'h00);
      q = q ^ (q << 1);
      q = q ^ (q << 2);
      q = q ^ (q << 4);
      if (q[7]) q = q ^ 8'h09;
      affine  = q ^ {q[6:0], q[7]} ^ {q[5:0], q[7:6]} ^ {q[4:0], q[7:5]} ^ {q[3:0], q[7:4]};
      sbox[p] = affine ^ 8'h63;
    end while (p != 1);
    sbox[0] = 8'h63;
    tables_built = 1;
  endfunction

  function automatic bit [31:0] crc32(bit [511:0] data, int length, bit [31:0] seed);
    bit [31:0] crc;
    build_tables();
    crc = ~seed;
    for (int i = 0; i < length; i++) crc = crc_table[crc[7:0]^data[8*i+:8]] ^ (crc >> 8);
    return ~crc;
  endfunction

  function automatic bit [511:0] substitute(bit [511:0] data, int length);
    bit [511:0] result;
    build_tables();
    for (int i = 0; i < length; i++) result[8*i+:8] = sbox[data[8*i+:8]];
    return result;
  endfunction

  function automatic bit [31:0] bucket_mask(int log2_buckets);
    return (32'd1 << log2_buckets) - 1;
  endfunction

  // Pointer-table offset m of a tag
  function automatic bit [29:0] tag_offset(bit [15:0] tag, int log2_buckets);
    bit [31:0] m;
    m = crc32({496'd0, tag}, 2, 32'd0) & bucket_mask(log2_buckets);
    return (m == 0) ? 30'd1 : m[29:0];
  endfunction

  // Primary, alternate and tag of a key; inline keys are 8 bytes
  function automatic key_hash_t hash_key(bit mode, int log2_buckets, bit [31:0] seed1,
                                         bit [31:0] seed2, bit [511:0] key, int length);
    key_hash_t result;
    bit [31:0] mask;
    bit [31:0] alternate;

    if (mode == 1'b0) length = 8;
    mask = bucket_mask(log2_buckets);
    result.h1 = crc32(key, length, seed1);
    result.h2 = crc32(substitute(key, length), length, seed2);
    result.tag = result.h2[31:16] ^ result.h2[15:0];
    result.primary = 30'(result.h1 & mask);
    if (mode == 1'b0) begin
      alternate = result.h2 & mask;
      if (alternate[29:0] == result.primary) alternate = {2'b0, result.primary ^ 30'd1};
      result.alternate = alternate[29:0];
    end else begin
      result.alternate = result.primary ^ tag_offset(result.tag, log2_buckets);
    end
    return result;
  endfunction

  // Other bucket and tag of every non-empty slot of a bucket line
  function automatic bucket_hash_t hash_bucket(bit mode, int log2_buckets, bit [31:0] seed1,
                                               bit [31:0] seed2, bit [29:0] bucket,
                                               bit [511:0] line);
    bucket_hash_t result;
    key_hash_t key_hash;
    bit [63:0] word;

    result = '0;
    if (mode == 1'b0) begin
      for (int slot = 0; slot < INLINE_SLOTS; slot++) begin
        word = line[128*slot+:64];
        if (word == 0) continue;
        key_hash = hash_key(1'b0, log2_buckets, seed1, seed2, {448'd0, word}, 8);
        result.check[slot] = 1'b1;
        result.other[30*slot+:30] =
            (bucket == key_hash.primary) ? key_hash.alternate : key_hash.primary;
        result.tag[16*slot+:16] = key_hash.tag;
      end
    end else begin
      for (int slot = 0; slot < POINTER_SLOTS; slot++) begin
        word = line[64*slot+:64];
        if (word[47:0] == 0) continue;
        result.check[slot] = 1'b1;
        result.other[30*slot+:30] = bucket ^ tag_offset(word[63:48], log2_buckets);
        result.tag[16*slot+:16] = word[63:48];
      end
    end
    return result;
  endfunction

endpackage
