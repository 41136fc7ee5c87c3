// Cross-check of the reference model against galois and reedsolo vectors.
module tb_model;
  import acf_model_pkg::*;

  localparam int SYM_W = 10;
  localparam int FIELD_POLY = 'h409;
  localparam int LANES = 32;
  localparam string REQUIRED[8] = '{
      "code",
      "message",
      "parity",
      "errors",
      "erasures",
      "syndromes",
      "result",
      "output"
  };

  acf_gf gf;
  acf_rs_model model[2];
  acf_rs_model other_model[string];
  int passed;
  int failed;
  bit read_failed;
  int kind_count[string];

  // One vector as read from the file
  string vec_id;
  string vec_kind;
  int vec_sym_w;
  int vec_poly;
  int vec_fcr;
  acf_code vec_code;
  int unsigned vec_msg[];
  int unsigned vec_parity[];
  int vec_err_pos[];
  int unsigned vec_err_val[];
  int vec_erased[];
  int unsigned vec_synd[];
  bit vec_corrected;
  int vec_symbols;
  int vec_bits;
  bit vec_detect;
  int vec_out_pos[];
  int unsigned vec_out_val[];

  function automatic int read_int(int fd, string what);
    string token;
    bit digits;
    digits = $fscanf(fd, "%s", token) == 1 && token.len() > 0;
    for (int i = 0; digits && i < token.len(); i++) digits = token[i] >= "0" && token[i] <= "9";
    if (!digits) begin
      $error("vector %s: cannot read %s from '%s'", vec_id, what, token);
      read_failed = 1;
      return -1;
    end
    return token.atoi();
  endfunction

  // Symbol list with its count in front, where a count of 0 means all zero
  function automatic bit read_symbols(int fd, string what, int size, ref int unsigned symbols[]);
    int count = read_int(fd, what);
    symbols = new[size];
    if (count != 0 && count != size) begin
      $error("vector %s: %0d %s symbols, expected %0d", vec_id, count, what, size);
      return 0;
    end
    for (int i = 0; i < count; i++) symbols[i] = read_int(fd, what);
    return 1;
  endfunction

  function automatic bit read_pairs(int fd, string what, ref int pos[], ref int unsigned val[]);
    int count = read_int(fd, what);
    if (count < 0) return 0;
    pos = new[count];
    val = new[count];
    for (int i = 0; i < count; i++) begin
      pos[i] = read_int(fd, what);
      val[i] = read_int(fd, what);
    end
    return 1;
  endfunction

  // Returns 1 with a full vector, 0 at end of file; a malformed vector counts as failed
  function automatic bit read_vector(int fd, output bit ok);
    string token;
    int ch;
    int k;
    int n;
    int t;
    int limit;
    bit seen[string];
    ok = 1;
    vec_id = "?";
    forever begin
      if ($fscanf(fd, "%s", token) != 1) return 0;
      if (token.substr(0, 0) != "#") break;
      do ch = $fgetc(fd); while (ch != "\n" && ch != -1);
    end
    if (token != "vector") begin
      $error("unexpected token '%s' after vector %s", token, vec_id);
      ok = 0;
      return 0;
    end
    void'($fscanf(fd, "%s %s", vec_id, vec_kind));
    vec_sym_w = SYM_W;
    vec_poly = FIELD_POLY;
    read_failed = 0;
    seen.delete();
    forever begin
      if ($fscanf(fd, "%s", token) != 1) begin
        $error("vector %s: file ends inside the vector", vec_id);
        ok = 0;
        return 0;
      end
      case (token)
        "end": begin
          if (read_failed) ok = 0;
          foreach (REQUIRED[i]) begin
            if (!seen.exists(REQUIRED[i])) begin
              $error("vector %s: no %s line", vec_id, REQUIRED[i]);
              ok = 0;
            end
          end
          return 1;
        end
        "field": begin
          vec_sym_w = read_int(fd, "field");
          vec_poly  = read_int(fd, "field");
          if (vec_sym_w < 2 || vec_sym_w > 16 || vec_poly >> vec_sym_w != 1) begin
            $error("vector %s: bad field line", vec_id);
            ok = 0;
          end
        end
        "code": begin
          vec_fcr = read_int(fd, "fcr");
          n = read_int(fd, "n");
          t = read_int(fd, "t");
          limit = read_int(fd, "limit");
          vec_code = new(n, t, limit, 0);
          if (vec_fcr < 0 || vec_fcr > 1 || vec_code.t < 1 || vec_code.n <= 2 * vec_code.t) begin
            $error("vector %s: bad code line", vec_id);
            ok = 0;
          end
          k = vec_code.n - 2 * vec_code.t;
        end
        "message":   if (!read_symbols(fd, "message", k, vec_msg)) ok = 0;
        "parity":    if (!read_symbols(fd, "parity", 2 * vec_code.t, vec_parity)) ok = 0;
        "errors":    if (!read_pairs(fd, "errors", vec_err_pos, vec_err_val)) ok = 0;
        "erasures": begin
          int count = read_int(fd, "erasures");
          vec_erased = new[count < 0 ? 0 : count];
          foreach (vec_erased[i]) vec_erased[i] = read_int(fd, "erasures");
        end
        "syndromes": if (!read_symbols(fd, "syndromes", 2 * vec_code.t, vec_synd)) ok = 0;
        "result": begin
          vec_corrected = read_int(fd, "result") != 0;
          vec_symbols   = read_int(fd, "result");
          vec_bits      = read_int(fd, "result");
          vec_detect    = read_int(fd, "result") != 0;
        end
        "output":    if (!read_pairs(fd, "output", vec_out_pos, vec_out_val)) ok = 0;
        default: begin
          $error("vector %s: unknown field '%s'", vec_id, token);
          ok = 0;
        end
      endcase
      seen[token] = 1;
    end
  endfunction

  // Default field models are built once; other fields on first use
  function automatic acf_rs_model field_model(int sym_w, int poly, int fcr);
    string key = $sformatf("%0d_%0h_%0d", sym_w, poly, fcr);
    if (sym_w == SYM_W && poly == FIELD_POLY) return model[fcr];
    if (!other_model.exists(key)) begin
      acf_gf field = new(sym_w, poly);
      other_model[key] = new(field, fcr, LANES);
    end
    return other_model[key];
  endfunction

  function automatic string verdict(bit corrected);
    if (corrected) return "corrected";
    return "uncorrectable";
  endfunction

  function automatic bit check_vector();
    acf_rs_model m = field_model(vec_sym_w, vec_poly, vec_fcr);
    int n = vec_code.n;
    int k = n - 2 * vec_code.t;
    int unsigned cw[];
    int unsigned rx[];
    int unsigned expected[];
    int unsigned synd[];
    bit erased[];
    acf_dec_result res;
    bit ok = 1;
    string tag = $sformatf(
        "vector %s (%s, GF(2^%0d), FCR %0d, %s)",
        vec_id,
        vec_kind,
        vec_sym_w,
        vec_fcr,
        vec_code.sprint()
    );

    // Encoder
    m.encode(vec_code, vec_msg, cw);
    for (int p = 0; p < n; p++) begin
      int unsigned want = (p < k) ? vec_msg[p] : vec_parity[p-k];
      if (cw[p] !== want) begin
        $error("%s: encoder symbol %0d is %0d, expected %0d", tag, p, cw[p], want);
        ok = 0;
        break;
      end
    end

    // Received word from the expected codeword, so a bad encoder does not hide the rest
    rx = new[n];
    for (int p = 0; p < n; p++) rx[p] = (p < k) ? vec_msg[p] : vec_parity[p-k];
    foreach (vec_err_pos[i]) rx[vec_err_pos[i]] ^= vec_err_val[i];
    erased = new[n];
    foreach (vec_erased[i]) erased[vec_erased[i]] = 1'b1;

    // Syndromes and detect-only verdict
    m.syndromes(vec_code, rx, synd);
    foreach (synd[j]) begin
      if (synd[j] !== vec_synd[j]) begin
        $error("%s: S%0d is %0d, expected %0d", tag, j, synd[j], vec_synd[j]);
        ok = 0;
      end
    end
    if (m.detect(vec_code, rx) !== vec_detect) begin
      $error("%s: detect verdict %0d, expected %0d", tag, !vec_detect, vec_detect);
      ok = 0;
    end

    // Decoder
    res = m.decode(vec_code, rx, erased);
    expected = rx;
    foreach (vec_out_pos[i]) expected[vec_out_pos[i]] ^= vec_out_val[i];
    if (res.corrected !== vec_corrected) begin
      $error("%s: decoded as %s, expected %s", tag, verdict(res.corrected), verdict(vec_corrected));
      ok = 0;
    end
    if (res.word.size() != n) begin
      $error("%s: decoder output has %0d symbols", tag, res.word.size());
      ok = 0;
    end else begin
      for (int p = 0; p < n; p++) begin
        if (res.word[p] !== expected[p]) begin
          $error("%s: output symbol %0d is %0d, expected %0d", tag, p, res.word[p], expected[p]);
          ok = 0;
          break;
        end
      end
    end
    if (res.symbols != vec_symbols || res.bits != vec_bits || res.f != vec_erased.size()) begin
      $error("%s: %0d symbols, %0d bits, %0d erasures; expected %0d, %0d, %0d", tag, res.symbols,
             res.bits, res.f, vec_symbols, vec_bits, vec_erased.size());
      ok = 0;
    end
    return ok;
  endfunction

  task automatic run_file(string path);
    int fd;
    int count = 0;
    bit ok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      failed++;
      return;
    end
    forever begin
      bit more = read_vector(fd, ok);
      if (!more) break;
      count++;
      if (!kind_count.exists(vec_kind)) kind_count[vec_kind] = 0;
      kind_count[vec_kind]++;
      if (ok && check_vector()) passed++;
      else failed++;
    end
    if (!ok) failed++;
    $fclose(fd);
    if (count == 0) begin
      $error("no vectors in %s", path);
      failed++;
    end
    $display("%s: %0d vectors", path, count);
  endtask

  // Extra RS(544,514) words drawn here, checked against the word that was sent
  task automatic run_random(int count);
    acf_code c = new(544, 15, 15, 0);
    int unsigned msg[];
    int unsigned cw[];
    int unsigned rx[];
    int unsigned synd[];
    bit erased[];
    acf_dec_result res;
    msg = new[c.n - 2 * c.t];
    for (int w = 0; w < count; w++) begin
      acf_rs_model m = model[w%2];
      int e;
      int f;
      int changed_symbols = 0;
      int changed_bits = 0;
      bit ok = 1;
      foreach (msg[i]) msg[i] = $urandom_range(gf.order);
      m.encode(c, msg, cw);
      m.syndromes(c, cw, synd);
      foreach (synd[j]) if (synd[j] != 0) ok = 0;

      // Half the words carry exactly t errors, the rest mix errors and erasures
      f = ($urandom_range(1) == 0) ? 0 : $urandom_range(2 * c.t);
      e = (f == 0) ? c.t : $urandom_range((2 * c.t - f) / 2);
      rx = cw;
      erased = new[c.n];
      for (int i = 0; i < e + f; i++) begin
        int p;
        do p = $urandom_range(c.n - 1); while (rx[p] != cw[p] || erased[p]);
        if (i < f) begin
          erased[p] = 1'b1;
          rx[p] = $urandom_range(gf.order);
        end else begin
          rx[p] = cw[p] ^ $urandom_range(gf.order, 1);
        end
        if (rx[p] != cw[p]) begin
          changed_symbols++;
          changed_bits += $countones(rx[p] ^ cw[p]);
        end
      end

      res = m.decode(c, rx, erased);
      if (!ok || !res.corrected || res.word != cw || res.symbols != changed_symbols ||
          res.bits != changed_bits || res.f != f) begin
        $error("random word %0d (FCR %0d, e=%0d, f=%0d) not restored", w, m.fcr, e, f);
        failed++;
      end else begin
        passed++;
      end
    end
    $display("random: %0d words", count);
  endtask

  initial begin
    string path;
    int random_count;
    random_count = 0;
    gf = new(SYM_W, FIELD_POLY);
    model[0] = new(gf, 0, LANES);
    model[1] = new(gf, 1, LANES);
    passed = 0;
    failed = 0;

    if ($value$plusargs("cases=%s", path)) run_file(path);
    if ($value$plusargs("vectors=%s", path)) run_file(path);
    void'($value$plusargs("random=%d", random_count));
    if (random_count > 0) run_random(random_count);

    foreach (kind_count[kind]) $display("  %s: %0d", kind, kind_count[kind]);
    if (passed + failed == 0) begin
      $error("nothing to check: give +cases=FILE, +vectors=FILE or +random=N");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model cross-check failed");
    $finish;
  end
endmodule
