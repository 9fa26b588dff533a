// =============================================================================
// kd_fuse_ref_pkg.sv : reference encoding of fuse repair blocks
// =============================================================================

package kd_fuse_ref_pkg;

  // One spare of one memory as the repair record names it
  typedef struct {
    int unsigned mem_id;
    bit          is_col;
    int unsigned index;
    bit          retired;
    int unsigned target;
  } ref_entry_t;

  function automatic logic [31:0] crc32_words(input logic [31:0] words[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[w]) begin
      for (int b = 0; b < 32; b++) begin
        crc = (crc >> 1) ^ ((crc[0] ^ words[w][b]) ? 32'hEDB8_8320 : 32'h0);
      end
    end
    return ~crc;
  endfunction

  // Records group the entries of consecutive equal memory ids
  function automatic void append_bits(ref bit stream[$], input int unsigned value, input int width);
    for (int i = 0; i < width; i++) begin
      stream.push_back(bit'((value >> i) & 1));
    end
  endfunction

  function automatic void build_block(input ref_entry_t entries[$], output logic [31:0] block[$]);
    bit          stream[$];
    int unsigned records;
    int          i;
    logic [31:0] words[$];
    logic [31:0] header;
    records = 0;
    i = 0;
    while (i < entries.size()) begin
      int j;
      j = i;
      while (j < entries.size() && entries[j].mem_id == entries[i].mem_id) j++;
      append_bits(stream, entries[i].mem_id, 7);
      append_bits(stream, j - i, 3);
      for (int k = i; k < j; k++) begin
        append_bits(stream, entries[k].is_col, 1);
        append_bits(stream, entries[k].index, 2);
        append_bits(stream, entries[k].retired, 1);
        if (!entries[k].retired) begin
          append_bits(stream, entries[k].target, entries[k].is_col ? 8 : 14);
        end
      end
      records++;
      i = j;
    end
    header = {8'hB5, 8'(records), 16'(stream.size())};
    words.push_back(header);
    for (int w = 0; w < (stream.size() + 31) / 32; w++) begin
      logic [31:0] word;
      word = '0;
      for (int b = 0; b < 32; b++) begin
        if (w * 32 + b < stream.size()) word[b] = stream[w * 32 + b];
      end
      words.push_back(word);
    end
    block = words;
    block.push_back(crc32_words(words));
  endfunction

endpackage
