// =============================================================================
// kd_fuse_ref_pkg.sv : reference encoding of fuse repair blocks
// =============================================================================

package kd_fuse_ref_pkg;

  localparam int unsigned REF_REGION_BASE = 4;
  localparam int unsigned REF_REGION_END  = 512;
  localparam logic [7:0]  REF_BLOCK       = 8'hB5;
  localparam logic [7:0]  REF_VOID        = 8'hFF;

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

  // Block extent in words: header, payload and CRC
  function automatic int unsigned block_extent(input logic [31:0] header);
    return 2 + (int'(header[15:0]) + 31) / 32;
  endfunction

  // Header of a block voided by the program command
  function automatic logic [31:0] void_header(input logic [31:0] header);
    return {REF_VOID, header[23:0]};
  endfunction

  // ===========================================================================
  // Boot walk of the repair region
  // ===========================================================================
  typedef struct {
    int unsigned found;
    int unsigned applied;
    int unsigned failed;
    int unsigned voided;
    int unsigned irq_crc;
    bit          crc_error;
    bit          region_error;
    int unsigned next_free;
  } ref_boot_t;

  function automatic int unsigned stream_field(input logic [31:0] payload[$], input int unsigned pos,
                                               input int width);
    int unsigned value;
    value = 0;
    for (int i = 0; i < width; i++) begin
      value |= int'(payload[(pos + i) / 32][(pos + i) % 32]) << i;
    end
    return value;
  endfunction

  // Entries of a payload of `bits` bits; a field cut off by the length is dropped
  function automatic void decode_payload(input logic [31:0] payload[$], input int unsigned bits,
                                         ref ref_entry_t entries[$]);
    int unsigned pos;
    pos = 0;
    while (pos + 10 <= bits) begin
      int unsigned mem_id;
      int unsigned count;
      mem_id = stream_field(payload, pos, 7);
      count  = stream_field(payload, pos + 7, 3);
      pos += 10;
      for (int k = 0; k < count; k++) begin
        ref_entry_t e;
        int         width;
        if (pos + 4 > bits) return;
        e.mem_id  = mem_id;
        e.is_col  = bit'(stream_field(payload, pos, 1));
        e.index   = stream_field(payload, pos + 1, 2);
        e.retired = bit'(stream_field(payload, pos + 3, 1));
        e.target  = 0;
        pos += 4;
        if (!e.retired) begin
          width = e.is_col ? 8 : 14;
          if (pos + width > bits) return;
          e.target = stream_field(payload, pos, width);
          pos += width;
        end
        entries.push_back(e);
      end
    end
  endfunction

  // Blocks are applied in order; void blocks are skipped silently, damaged
  // blocks and bad CRCs set the CRC error, and a wrong marker or a length past
  // the region closes it.
  function automatic void ref_boot(input logic [31:0] image[$], output ref_boot_t result,
                                   output ref_entry_t entries[$]);
    int unsigned ptr;
    result = '{default: 0};
    entries.delete();
    ptr = REF_REGION_BASE;
    while (ptr < REF_REGION_END) begin
      logic [31:0] header;
      logic [7:0]  marker;
      int unsigned extent;
      header = image[ptr];
      marker = header[31:24];
      extent = block_extent(header);
      if (header == '0) break;
      if (((marker & REF_BLOCK) != REF_BLOCK) || (ptr + extent > REF_REGION_END)) begin
        result.region_error = 1'b1;
        result.irq_crc++;
        ptr = REF_REGION_END;
        break;
      end
      if (marker == REF_VOID) begin
        result.voided++;
      end else if (marker != REF_BLOCK) begin
        result.found++;
        result.failed++;
        result.crc_error = 1'b1;
        result.irq_crc++;
      end else begin
        logic [31:0] words[$];
        logic [31:0] payload[$];
        for (int w = 0; w < extent - 1; w++) words.push_back(image[ptr + w]);
        payload = words[1:$];
        result.found++;
        if (crc32_words(words) == image[ptr + extent - 1]) begin
          result.applied++;
          decode_payload(payload, header[15:0], entries);
        end else begin
          result.failed++;
          result.crc_error = 1'b1;
          result.irq_crc++;
        end
      end
      ptr += extent;
    end
    result.next_free = ptr;
  endfunction

endpackage
