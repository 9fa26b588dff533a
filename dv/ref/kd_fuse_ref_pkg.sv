// =============================================================================
// kd_fuse_ref_pkg.sv : reference encoding of fuse repair blocks
// =============================================================================

package kd_fuse_ref_pkg;

  localparam int unsigned REF_REGION_BASE  = 4;
  localparam int unsigned REF_REGION_LAST  = 511;
  localparam logic [7:0]  REF_BLOCK_MARKER = 8'hB5;
  localparam logic [7:0]  REF_VOID_MARKER  = 8'hFF;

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

  // ===========================================================================
  // Void blocks and the boot walk
  // ===========================================================================
  // Words of a block with the given payload length: header, payload, CRC
  function automatic int unsigned block_words(input int unsigned bits);
    return 2 + (bits + 31) / 32;
  endfunction

  // A failed program command voids its block by programming bits 30, 27 and 25
  function automatic logic [31:0] void_header(input logic [31:0] header);
    return header | 32'h4A00_0000;
  endfunction

  typedef struct {
    bit          crc_error;
    bit          region_error;
    int unsigned found;
    int unsigned applied;
    int unsigned failed;
    int unsigned voided;
    int unsigned irq_crc;
    int unsigned next_free;
    int unsigned last_read;
  } ref_boot_t;

  function automatic logic [31:0] boot_blocks_word(input ref_boot_t r);
    return {8'(r.voided), 8'(r.failed), 8'(r.applied), 8'(r.found)};
  endfunction

  function automatic int unsigned take_bits(input logic [31:0] image[], input int unsigned first,
                                            ref int unsigned pos, input int width);
    int unsigned v;
    v = 0;
    for (int i = 0; i < width; i++) begin
      if (image[first + pos / 32][pos % 32]) v |= 1 << i;
      pos++;
    end
    return v;
  endfunction

  // Records of one payload as entries, in payload order
  function automatic void decode_payload(input logic [31:0] image[], input int unsigned first,
                                         input int unsigned bits, ref ref_entry_t entries[$]);
    int unsigned pos;
    pos = 0;
    while (pos + 10 <= bits) begin
      int unsigned mem_id;
      int unsigned count;
      mem_id = take_bits(image, first, pos, 7);
      count  = take_bits(image, first, pos, 3);
      for (int e = 0; e < int'(count); e++) begin
        ref_entry_t x;
        x.mem_id  = mem_id;
        x.is_col  = take_bits(image, first, pos, 1);
        x.index   = take_bits(image, first, pos, 2);
        x.retired = take_bits(image, first, pos, 1);
        x.target  = x.retired ? 0 : take_bits(image, first, pos, x.is_col ? 8 : 14);
        entries.push_back(x);
      end
    end
  endfunction

  // Boot walk of a whole fuse image: classes each header by its marker,
  // checks lengths against the end of the region, and lists the entries of
  // the blocks with a good CRC in the order they are applied
  function automatic void boot_walk(input logic [31:0] image[], output ref_boot_t r,
                                    output ref_entry_t applied[$]);
    int unsigned w;
    r = '{default: 0};
    applied = {};
    w = REF_REGION_BASE;
    while (w <= REF_REGION_LAST) begin
      logic [31:0] header;
      logic [7:0]  marker;
      int unsigned words;
      header = image[w];
      r.last_read = w;
      if (header == 0) break;
      marker = header[31:24];
      words  = block_words(header[15:0]);
      if ((marker & REF_BLOCK_MARKER) != REF_BLOCK_MARKER || w + words - 1 > REF_REGION_LAST) begin
        r.region_error = 1'b1;
        r.irq_crc++;
        r.next_free    = REF_REGION_LAST + 1;
        return;
      end
      if (marker == REF_VOID_MARKER) begin
        r.voided++;
      end else if (marker != REF_BLOCK_MARKER) begin
        r.found++;
        r.failed++;
        r.crc_error = 1'b1;
        r.irq_crc++;
      end else begin
        logic [31:0] covered[$];
        for (int i = 0; i < int'(words) - 1; i++) covered.push_back(image[w + i]);
        r.found++;
        r.last_read = w + words - 1;
        if (crc32_words(covered) == image[w + words - 1]) begin
          r.applied++;
          decode_payload(image, w + 1, header[15:0], applied);
        end else begin
          r.failed++;
          r.crc_error = 1'b1;
          r.irq_crc++;
        end
      end
      w += words;
    end
    r.next_free = w;
  endfunction

endpackage
