// =============================================================================
// jq_ref_pkg.sv : descriptor builder and reference parameter checks
// =============================================================================

package jq_ref_pkg;

  localparam int DESC_BYTES = 128;
  localparam int CPL_BYTES = 32;

  // Status codes
  localparam int ST_OK = 0;
  localparam int ST_BAD_FIELD = 1;
  localparam int ST_UNSUPPORTED = 2;
  localparam int ST_BAD_TABLE = 3;
  localparam int ST_DMA_ERR = 4;
  localparam int ST_FETCH_ERR = 5;

  typedef byte unsigned desc_t[DESC_BYTES];

  typedef struct {
    int unsigned     tag;
    int              op;
    int              k;
    int              windows;
    int              memory;
    int              ilv;
    int              fb;
    int              ff;
    int              harq;
    int              soft_out;
    int              in_shift;
    int              dec_shift;
    int              f1;
    int              f2;
    int              e;
    int              k0;
    int unsigned     mask;
    int              period;
    int              half_limit;
    int              min_half;
    int              stab;
    int              crc_len;
    int              crc_poly;
    longint unsigned in_addr;
    longint unsigned harq_addr;
    longint unsigned table_addr;
    longint unsigned out_addr;
    longint unsigned soft_addr;
    int              scale[32];
  } fields_t;

  typedef struct {
    int status;
    int field;
  } verdict_t;

  typedef struct {
    bit encoder;
    bit harq;
    bit table_mode;
    bit soft_export;
  } build_t;

  // ===========================================================================
  // Number theory, written plainly
  // ===========================================================================
  function automatic int gcd(int a, int b);
    while (b != 0) begin
      automatic int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function automatic int radical(int n);
    int result = 1;
    for (int p = 2; p <= n; p++) begin
      if (n % p == 0) begin
        result *= p;
        while (n % p == 0) n /= p;
      end
    end
    return result;
  endfunction

  // The check as the specification words it
  function automatic bit qpp_formula(int k, int f1, int f2);
    longint p = 1;
    if (f1 >= k || f2 >= k) return 0;
    if (gcd(f1, k) != 1) return 0;
    for (int i = 0; i < 12; i++) p = (p * f2) % k;
    return p == 0;
  endfunction

  // Brute force: does pi(j) = (f1 j + f2 j^2) mod K hit every address once
  function automatic bit qpp_permutes(int k, int f1, int f2);
    bit seen[];
    seen = new[k];
    for (int j = 0; j < k; j++) begin
      automatic longint pi = (longint'(f1) * j + longint'(f2) * j * j) % k;
      if (seen[pi]) return 0;
      seen[pi] = 1;
    end
    return 1;
  endfunction

  // Smallest valid coefficient pair for a legal K
  function automatic void valid_qpp(input int k, output int f1, output int f2);
    f1 = 3;
    while (gcd(f1, k) != 1) f1 += 2;
    f2 = radical(k);
  endfunction


  // ===========================================================================
  // Ring rules
  // ===========================================================================
  localparam int BURST_DESCS = 8;
  localparam int DESC_BEATS = 4;

  // Largest read that may start at index first: up to eight descriptors,
  // never past the producer index or the ring end
  function automatic int max_transfer(int first, int prod, int log2_size);
    int size = 1 << log2_size;
    int waiting = (prod - first + size) % size;
    int to_end = size - first;
    int most = BURST_DESCS;
    if (waiting < most) most = waiting;
    if (to_end < most) most = to_end;
    return most;
  endfunction

  // Descriptor of a read that a failing beat belongs to, counted from the
  // first descriptor of the read
  function automatic int failing_descriptor(int beat);
    return beat / DESC_BEATS;
  endfunction

  // A record may go to a slot only while one slot stays empty before CPL_CONS
  function automatic bit slot_allowed(int slot, int cons, int log2_size);
    int size = 1 << log2_size;
    return (slot - cons + size) % size < size - 1;
  endfunction

  // ===========================================================================
  // Descriptor packing
  // ===========================================================================
  function automatic void put(ref desc_t d, input int offset, input int lsb, input int width,
                              input longint unsigned value);
    for (int b = 0; b < width; b++) begin
      automatic int bit_pos = offset * 8 + lsb + b;
      d[bit_pos/8][bit_pos%8] = value[b];
    end
  endfunction

  function automatic longint unsigned get(const ref desc_t d, input int offset, input int lsb,
                                          input int width);
    longint unsigned value = 0;
    for (int b = 0; b < width; b++) begin
      automatic int bit_pos = offset * 8 + lsb + b;
      value[b] = d[bit_pos/8][bit_pos%8];
    end
    return value;
  endfunction

  // Reserved bits get noise so that the checks prove they ignore them
  function automatic void pack(input fields_t f, output desc_t d);
    for (int i = 0; i < DESC_BYTES; i++) d[i] = 8'($urandom);
    put(d, 'h00, 0, 32, f.tag);
    put(d, 'h04, 0, 4, f.op);
    put(d, 'h04, 8, 13, f.k);
    put(d, 'h04, 24, 4, f.windows);
    put(d, 'h04, 28, 2, f.memory);
    put(d, 'h04, 31, 1, f.ilv);
    put(d, 'h08, 0, 4, f.fb);
    put(d, 'h08, 4, 4, f.ff);
    put(d, 'h08, 8, 2, f.harq);
    put(d, 'h08, 12, 1, f.soft_out);
    put(d, 'h08, 16, 3, f.in_shift);
    put(d, 'h08, 20, 2, f.dec_shift);
    put(d, 'h0C, 0, 13, f.f1);
    put(d, 'h0C, 16, 13, f.f2);
    put(d, 'h10, 0, 16, f.e);
    put(d, 'h10, 16, 15, f.k0);
    put(d, 'h14, 0, 32, f.mask);
    put(d, 'h18, 0, 6, f.period);
    put(d, 'h18, 8, 6, f.half_limit);
    put(d, 'h18, 16, 6, f.min_half);
    put(d, 'h18, 23, 1, f.stab);
    put(d, 'h18, 24, 5, f.crc_len);
    put(d, 'h1C, 0, 24, f.crc_poly);
    put(d, 'h20, 0, 64, f.in_addr);
    put(d, 'h28, 0, 64, f.harq_addr);
    put(d, 'h30, 0, 64, f.table_addr);
    put(d, 'h38, 0, 64, f.out_addr);
    put(d, 'h40, 0, 64, f.soft_addr);
    for (int h = 0; h < 32; h++) put(d, 'h60 + h, 0, 8, f.scale[h]);
  endfunction

  // A legal decode job at K = 40
  function automatic fields_t base_decode();
    fields_t f;
    f.tag        = 32'hC0DE_0000;
    f.op         = 1;
    f.k          = 40;
    f.windows    = 0;
    f.memory     = 3;
    f.ilv        = 0;
    f.fb         = 'hB;
    f.ff         = 'hD;
    f.harq       = 0;
    f.soft_out   = 0;
    f.in_shift   = 0;
    f.dec_shift  = 1;
    f.f1         = 3;
    f.f2         = 10;
    f.e          = 120;
    f.k0         = 0;
    f.mask       = 32'hFFFF_FFFF;
    f.period     = 32;
    f.half_limit = 16;
    f.min_half   = 2;
    f.stab       = 1;
    f.crc_len    = 24;
    f.crc_poly   = 'h864CFB;
    f.in_addr    = 64'h0000_1234_5000_0001;
    f.harq_addr  = 64'h0000_2000_0000_0003;
    f.table_addr = 64'h0000_3000_0000_0005;
    f.out_addr   = 64'h0000_4000_0000_0007;
    f.soft_addr  = 64'h0000_5000_0000_0009;
    for (int h = 0; h < 32; h++) f.scale[h] = 11;
    return f;
  endfunction

  function automatic fields_t base_encode();
    fields_t f = base_decode();
    f.op  = 2;
    f.tag = 32'hE0C0_0000;
    return f;
  endfunction

  // Move a legal job to another legal K
  function automatic void set_k(ref fields_t f, input int k);
    f.k = k;
    valid_qpp(k, f.f1, f.f2);
    f.e  = 3 * k;
    f.k0 = 0;
  endfunction

  // Field edits written as "name=value" words, for example "legal_k=6144
  // f1=263 scale[3]=99". Values are decimal or 0x hex with optional
  // underscores. legal_k moves the job to a legal K as set_k does, and scale
  // without an index sets all 32 bytes.
  function automatic longint unsigned edit_value(input string text);
    string           digits = "";
    longint unsigned value = 0;
    bit              hex = text.len() > 2 && text.substr(0, 1) == "0x";
    int              found;
    for (int i = hex ? 2 : 0; i < text.len(); i++) begin
      if (text[i] != "_") digits = {digits, string'(text[i])};
    end
    found = hex ? $sscanf(digits, "%h", value) : $sscanf(digits, "%d", value);
    if (digits.len() == 0 || found != 1) $fatal(1, "bad value in field edit: %s", text);
    return value;
  endfunction

  function automatic void edit_field(ref fields_t f, input string name,
                                     input longint unsigned value);
    int index;
    if (name.len() > 7 && name.substr(0, 5) == "scale[" && name[name.len()-1] == "]") begin
      index = name.substr(6, name.len() - 2).atoi();
      if (index < 0 || index > 31) $fatal(1, "bad scale index in field edit: %s", name);
      f.scale[index] = int'(value);
      return;
    end
    case (name)
      "legal_k":    set_k(f, int'(value));
      "op":         f.op = int'(value);
      "k":          f.k = int'(value);
      "windows":    f.windows = int'(value);
      "memory":     f.memory = int'(value);
      "ilv":        f.ilv = int'(value);
      "fb":         f.fb = int'(value);
      "ff":         f.ff = int'(value);
      "harq":       f.harq = int'(value);
      "soft_out":   f.soft_out = int'(value);
      "in_shift":   f.in_shift = int'(value);
      "f1":         f.f1 = int'(value);
      "f2":         f.f2 = int'(value);
      "e":          f.e = int'(value);
      "k0":         f.k0 = int'(value);
      "mask":       f.mask = 32'(value);
      "period":     f.period = int'(value);
      "half_limit": f.half_limit = int'(value);
      "min_half":   f.min_half = int'(value);
      "crc_len":    f.crc_len = int'(value);
      "crc_poly":   f.crc_poly = int'(value);
      "in_addr":    f.in_addr = value;
      "harq_addr":  f.harq_addr = value;
      "table_addr": f.table_addr = value;
      "out_addr":   f.out_addr = value;
      "soft_addr":  f.soft_addr = value;
      "scale":      for (int h = 0; h < 32; h++) f.scale[h] = int'(value);
      default:      $fatal(1, "unknown field in field edit: %s", name);
    endcase
  endfunction

  // One "name=value" word
  function automatic void edit_word(ref fields_t f, input string word);
    int split = -1;
    for (int i = word.len() - 1; i >= 0; i--) if (word[i] == "=") split = i;
    if (split < 1 || split == word.len() - 1) $fatal(1, "bad field edit: %s", word);
    edit_field(f, word.substr(0, split - 1), edit_value(word.substr(split + 1, word.len() - 1)));
  endfunction

  function automatic void edit(ref fields_t f, input string edits);
    int start = 0;
    for (int i = 0; i <= edits.len(); i++) begin
      if (i == edits.len() || edits[i] == " ") begin
        if (i > start) edit_word(f, edits.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  // ===========================================================================
  // Reference checks, in table order
  // ===========================================================================
  function automatic verdict_t ref_check(const ref desc_t d, input int ring, input build_t opt);
    verdict_t v;
    int op, k, windows, memory, ilv, fb, ff, harq, soft_out, in_shift, f1, f2, e, k0;
    int period, half_limit, min_half, crc_len, crc_poly;
    longint unsigned mask;
    bit decode;
    bit addr_ok;

    op         = int'(get(d, 'h04, 0, 4));
    k          = int'(get(d, 'h04, 8, 13));
    windows    = int'(get(d, 'h04, 24, 4));
    memory     = int'(get(d, 'h04, 28, 2));
    ilv        = int'(get(d, 'h04, 31, 1));
    fb         = int'(get(d, 'h08, 0, 4));
    ff         = int'(get(d, 'h08, 4, 4));
    harq       = int'(get(d, 'h08, 8, 2));
    soft_out   = int'(get(d, 'h08, 12, 1));
    in_shift   = int'(get(d, 'h08, 16, 3));
    f1         = int'(get(d, 'h0C, 0, 13));
    f2         = int'(get(d, 'h0C, 16, 13));
    e          = int'(get(d, 'h10, 0, 16));
    k0         = int'(get(d, 'h10, 16, 15));
    mask       = get(d, 'h14, 0, 32);
    period     = int'(get(d, 'h18, 0, 6));
    half_limit = int'(get(d, 'h18, 8, 6));
    min_half   = int'(get(d, 'h18, 16, 6));
    crc_len    = int'(get(d, 'h18, 24, 5));
    crc_poly   = int'(get(d, 'h1C, 0, 24));
    decode     = ring == 0;
    if (in_shift >= 4) in_shift -= 8;

    v.status = ST_BAD_FIELD;

    // 1 OP
    v.field  = 1;
    if (!decode && !opt.encoder) begin
      v.status = ST_UNSUPPORTED;
      return v;
    end
    if (op != (decode ? 1 : 2)) return v;

    // 2 K
    v.field = 2;
    if (k % 8 != 0 || k < 40 || k > 6144) return v;

    // 3 WINDOWS
    v.field = 3;
    if (decode) begin
      if (!(windows inside {0, 1, 2, 4, 8})) return v;
      if (windows != 0 && (k / windows) % 2 != 0) return v;
    end

    // 4 MEMORY
    v.field = 4;
    if (!(memory inside {2, 3})) return v;

    // 5 POLY_FB
    v.field = 5;
    if (fb % 2 == 0 || (fb >> memory) != 1) return v;

    // 6 POLY_FF
    v.field = 6;
    if (ff == 0 || (ff >> (memory + 1)) != 0) return v;

    // 7 ILV_MODE
    v.field = 7;
    if (ilv == 1 && !opt.table_mode) begin
      v.status = ST_UNSUPPORTED;
      return v;
    end

    // 8 QPP
    v.field = 8;
    if (ilv == 0 && !qpp_formula(k, f1, f2)) return v;

    // 9 E
    v.field = 9;
    if (20 * k > 19 * e || e > 5 * k) return v;

    // 10 K0
    v.field = 10;
    if (k0 >= 3 * k + 4 * memory) return v;

    // 11 MASK
    v.field = 11;
    if (period < 1 || period > 32) return v;
    if ((mask & ((64'd1 << period) - 1)) == 0) return v;

    if (decode) begin
      // 12 HARQ_MODE
      v.field = 12;
      if (harq == 3) return v;
      if (harq != 0 && !opt.harq) begin
        v.status = ST_UNSUPPORTED;
        return v;
      end

      // 13 SOFT_OUT
      v.field = 13;
      if (soft_out != 0 && !opt.soft_export) begin
        v.status = ST_UNSUPPORTED;
        return v;
      end

      // 14 IN_SHIFT
      v.field = 14;
      if (in_shift < -3 || in_shift > 3) return v;

      // 15 HALF_LIMIT
      v.field = 15;
      if (half_limit < 1 || half_limit > 32) return v;

      // 16 MIN_HALF
      v.field = 16;
      if (min_half > half_limit) return v;

      // 17 CRC
      v.field = 17;
      if (crc_len > 24 || crc_len >= k || (crc_poly >> crc_len) != 0) return v;

      // 18 SCALE
      v.field = 18;
      for (int h = 0; h < 32; h++) if (d['h60+h] > 16) return v;
    end

    // 19 ADDR
    v.field = 19;
    addr_ok = get(d, 'h20, 48, 16) == 0 && get(d, 'h38, 48, 16) == 0;
    if (ilv == 1 && get(d, 'h30, 48, 16) != 0) addr_ok = 0;
    if (decode && harq != 0 && get(d, 'h28, 48, 16) != 0) addr_ok = 0;
    if (decode && soft_out != 0 && get(d, 'h40, 48, 16) != 0) addr_ok = 0;
    if (!addr_ok) return v;

    v.status = ST_OK;
    v.field  = 0;
    return v;
  endfunction

  // Window count the decoder will run
  function automatic int resolved_windows(int k, int windows);
    if (windows != 0) return windows;
    return (k % 16 == 0) ? 8 : 4;
  endfunction

endpackage
