// ita_em_hash_model: the exact-match bucket hashes as the exact-match chapter defines them
// ("Hash functions": CRC-32 and CRC-32C over the 60-bit key, start 0xFFFFFFFF, bit 59 first,
// the bucket index in the low bits), and keys that select the same two buckets as a given key:
// the index map is linear apart from its constant, so a key XORed with any sum of MAC-bit
// differences in the kernel of the combined index map selects the same buckets. Used to put
// chosen stations into the overflow CAM. No state but the kernel of one configuration.
class ita_em_hash_model;
  localparam logic [31:0] POLY0 = 32'h04C1_1DB7;
  localparam logic [31:0] POLY1 = 32'h1EDC_6F41;
  int unsigned idx_w;  // bucket index bits of one sub-table
  ita_pkg::ita_mac_key_t kernel[$];  // MAC-bit differences that keep both bucket indices

  function new(ita_pkg::ita_cfg_t cfg);
    // Two sub-tables of 4-way buckets hold the configuration's entries.
    idx_w = $clog2(cfg.mac_entries / 8);
    build_kernel();
  endfunction

  static function logic [31:0] crc60(logic [59:0] key, logic [31:0] poly, logic [31:0] start);
    logic [31:0] crc;
    crc = start;
    for (int i = 59; i >= 0; i--) begin
      logic fb;
      fb  = crc[31] ^ key[i];
      crc = crc << 1;
      if (fb) crc ^= poly;
    end
    return crc;
  endfunction

  function int unsigned bucket_of(ita_pkg::ita_mac_key_t key, int unsigned sub);
    logic [31:0] c;
    c = crc60(60'(key), sub == 0 ? POLY0 : POLY1, 32'hFFFF_FFFF);
    return int'(c & ((32'd1 << idx_w) - 1));
  endfunction

  // The linear part of the combined index of a key difference (zero start value).
  function logic [63:0] image(logic [59:0] d);
    logic [31:0] c0;
    logic [31:0] c1;
    c0 = crc60(d, POLY0, 32'h0) & ((32'd1 << idx_w) - 1);
    c1 = crc60(d, POLY1, 32'h0) & ((32'd1 << idx_w) - 1);
    return {c1, c0};
  endfunction

  // Gaussian elimination over the 48 MAC bits (the VID stays): each combination of unit
  // differences whose image reduces to zero is a kernel vector.
  function void build_kernel();
    logic [63:0] red [48];
    logic [59:0] comb[48];
    for (int i = 0; i < 48; i++) begin
      comb[i] = 60'(1) << i;
      red[i]  = image(comb[i]);
    end
    for (int col = 0, row = 0; col < 64 && row < 48; col++) begin
      int piv;
      piv = -1;
      for (int r = row; r < 48; r++) begin
        if (red[r][col]) begin
          piv = r;
          break;
        end
      end
      if (piv < 0) continue;
      begin
        logic [63:0] tr;
        logic [59:0] tc;
        tr        = red[piv];
        tc        = comb[piv];
        red[piv]  = red[row];
        comb[piv] = comb[row];
        red[row]  = tr;
        comb[row] = tc;
      end
      for (int r = 0; r < 48; r++) begin
        if (r != row && red[r][col]) begin
          red[r] ^= red[row];
          comb[r] ^= comb[row];
        end
      end
      row++;
    end
    kernel.delete();
    for (int i = 0; i < 48; i++)
    if (red[i] == '0) kernel.push_back(ita_pkg::ita_mac_key_t'(comb[i]));
  endfunction

  // TBL_MAC index of way w of bucket b of sub-table s (registers chapter, "Table data
  // layouts": bucket entries {sub_table, bucket, way}, 4-way buckets).
  function int unsigned place_index(int unsigned s, int unsigned b, int unsigned w);
    return (s << (idx_w + 2)) | (b << 2) | w;
  endfunction

  // A unicast, non-zero MAC in VLAN vid that selects the same two buckets as key k, different
  // from k.
  function ita_pkg::ita_mac_key_t same_buckets(ita_pkg::ita_mac_key_t k);
    for (int t = 0; t < 1000; t++) begin
      ita_pkg::ita_mac_key_t d;
      ita_pkg::ita_mac_key_t n;
      d = '0;
      foreach (kernel[i]) if ($urandom_range(1)) d ^= kernel[i];
      n = k ^ d;
      if (n != k && !n.mac[40] && n.mac != '0) return n;
    end
    return k;
  endfunction
endclass
