// Checks a translation cache image from the translator against the reference decoder
// and the lookup table functions of the native package
/* verilator lint_off BLKSEQ */
module lod_tb_native_image;
  import lod_pkg::*;
  import lod_native_pkg::*;

  localparam logic [PADDR_W-1:0] HASH_BASE = 40'h00_8030_0000;
  localparam int unsigned HASH_SIZE_LOG2 = 10;
  localparam logic [PADDR_W-1:0] BITMAP_BASE = 40'h00_8031_0000;
  localparam int unsigned IMAGE_WORDS = 262144;

  bit [127:0] image [IMAGE_WORDS];
  int errors = 0;
  int bundles = 0;
  int routines = 0;
  bit in_firmware = 0;

  function automatic logic [31:0] word_at(logic [PADDR_W-1:0] address);
    bit [127:0] line;
    line = image[(address - MEMORY_BASE) >> 4];
    return line[32 * address[3:2] +: 32];
  endfunction

  function automatic logic [63:0] dword_at(logic [PADDR_W-1:0] address);
    return {word_at(address + 4), word_at(address)};
  endfunction

  function automatic logic [7:0] byte_at(logic [PADDR_W-1:0] address);
    bit [127:0] line;
    line = image[(address - MEMORY_BASE) >> 4];
    return line[8 * address[3:0] +: 8];
  endfunction

  task automatic fail(string text);
    errors++;
    $error("image: %s", text);
  endtask

  initial begin
    string list_file;
    string pair;
    int list;
    if (!$value$plusargs("native_list=%s", list_file)) begin
      $fatal(1, "image: +native_list is required");
    end
    list = $fopen(list_file, "r");
    if (list == 0) $fatal(1, "image: cannot open %s", list_file);

    // The contract's hash example, computed by the package
    if (hash_bucket(40'h00_8010_0000, 10, 40'h00_8000_1A3E) != 40'h00_8010_47C0) begin
      fail("hash of the contract's example");
    end

    while ($fgets(pair, list) > 0) begin
      string image_file;
      string map_file;
      if ($sscanf(pair, "%s %s", image_file, map_file) == 2) begin
        check_image(image_file, map_file);
      end
    end
    $display("image: %0d routines and %0d bundles checked, %0d errors", routines, bundles, errors);
    if (routines == 0 || bundles == 0) fail("nothing checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  task automatic check_image(string image_file, string map_file);
    string line;
    int map;
    foreach (image[i]) image[i] = '0;
    $readmemh(image_file, image);
    map = $fopen(map_file, "r");
    if (map == 0) begin
      fail($sformatf("cannot open %s", map_file));
      return;
    end
    in_firmware = 0;
    while ($fgets(line, map) > 0) begin
      string kind;
      string name;
      logic [63:0] guest;
      logic [63:0] native;
      logic [63:0] ppn;
      logic [63:0] bucket;
      int priv;
      int count;
      int loop;
      int slots;
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "firmware") begin
        in_firmware = 1;
      end else if (kind == "routine") begin
        logic [63:0] word0;
        logic [63:0] word1;
        bit found;
        if ($sscanf(line, "routine %s guest %h priv %d native %h ppn %h bucket %h guest_count %d loop %d",
                    name, guest, priv, native, ppn, bucket, count, loop) != 8) begin
          fail($sformatf("unparsed line: %s", line));
          continue;
        end
        routines++;
        in_firmware = 0;
        if (hash_bucket(HASH_BASE, HASH_SIZE_LOG2, guest[39:0]) != bucket[39:0]) begin
          fail($sformatf("%s: bucket %h, the package gives %h", name, bucket,
                         hash_bucket(HASH_BASE, HASH_SIZE_LOG2, guest[39:0])));
        end
        if (native[3:0] != 0) fail($sformatf("%s: entry %h not 16-byte aligned", name, native));
        lookup_entry(guest[39:0], priv_e'(priv), native[39:0], ppn[27:0], word0, word1);
        found = 0;
        for (int e = 0; e < 4; e++) begin
          if (dword_at(bucket[39:0] + 40'(16 * e)) == word0 && dword_at(bucket[39:0] + 40'(16 * e + 8)) == word1) begin
            found = 1;
          end
        end
        if (!found) fail($sformatf("%s: bucket %h lacks the entry", name, bucket));
        if (!byte_at(bitmap_byte(BITMAP_BASE, ppn[27:0]))[ppn[2:0]]) begin
          fail($sformatf("%s: bitmap bit of page %h clear", name, ppn));
        end
      end else if (kind == "bundle") begin
        logic [63:0] address;
        logic [31:0] words[$];
        bundle_t decoded;
        decode_info_t info;
        int valid_slots;
        int gpc;
        int gcount;
        bit has_commit;
        if ($sscanf(line, "bundle %h slots %d", address, slots) != 2) begin
          fail($sformatf("unparsed line: %s", line));
          continue;
        end
        bundles++;
        words.delete();
        for (int i = 0; i < MAX_BUNDLE_WORDS; i++) words.push_back(word_at(address[39:0] + 40'(4 * i)));
        decoded = decode_bundle(words, address, in_firmware, 3'd0, info);
        has_commit = $sscanf(line, "bundle %h slots %d commit gpc x%d count %d", address, slots, gpc, gcount) == 4;
        if (info.illegal) begin
          if (!(words[0][31:26] != 0)) fail($sformatf("bundle %h illegal: %s", address, info.reason));
          continue;
        end
        valid_slots = 0;
        for (int s = 0; s < NUM_SLOTS; s++) valid_slots += decoded.slot[s].valid;
        if (valid_slots != slots) fail($sformatf("bundle %h: %0d slots decoded, %0d laid out", address, valid_slots, slots));
        if (decoded.commit.valid != has_commit) fail($sformatf("bundle %h: commit attribute", address));
        if (has_commit && (decoded.commit.guest_pc_reg != 6'(gpc) || decoded.commit.guest_count != 8'(gcount))) begin
          fail($sformatf("bundle %h: commit fields", address));
        end
        if (decoded.pc_next - address > 32 || address[1:0] != 0) fail($sformatf("bundle %h: length", address));
      end
    end
    $fclose(map);
  endtask
endmodule
