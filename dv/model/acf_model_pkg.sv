// Transaction-level reference model of the Accordion-FEC codec.
package acf_model_pkg;

  // GF(2^m) arithmetic, alpha = x
  class acf_gf;
    int sym_w;
    int poly;
    int size;
    int order;
    int exp_table[];
    int log_table[];

    function new(int sym_w = 10, int poly = 'h409);
      int x;
      this.sym_w = sym_w;
      this.poly  = poly;
      size       = 1 << sym_w;
      order      = size - 1;

      // Two periods of the antilog table, so a sum of two logs indexes it directly
      exp_table  = new[2 * order + 1];
      log_table  = new[size];
      foreach (log_table[i]) log_table[i] = -1;
      x = 1;
      for (int i = 0; i < order; i++) begin
        if (log_table[x] != -1) $fatal(1, "acf_gf: polynomial 'h%0h is not primitive", poly);
        log_table[x]       = i;
        exp_table[i]       = x;
        exp_table[i+order] = x;
        x                  = x << 1;
        if ((x & size) != 0) x = x ^ poly;
      end
      exp_table[2*order] = 1;
      if (x != 1) $fatal(1, "acf_gf: polynomial 'h%0h is not primitive", poly);
    endfunction

    function int unsigned add(int unsigned a, int unsigned b);
      return a ^ b;
    endfunction

    function int unsigned mul(int unsigned a, int unsigned b);
      if (a == 0 || b == 0) return 0;
      return exp_table[log_table[a]+log_table[b]];
    endfunction

    function int unsigned div(int unsigned a, int unsigned b);
      if (b == 0) begin
        $error("acf_gf: division by zero");
        return 0;
      end
      if (a == 0) return 0;
      return exp_table[log_table[a]+order-log_table[b]];
    endfunction

    function int unsigned inv(int unsigned a);
      if (a == 0) begin
        $error("acf_gf: inverse of zero");
        return 0;
      end
      return exp_table[order-log_table[a]];
    endfunction

    // alpha^e for any integer e
    function int unsigned pow(int e);
      int r = e % order;
      if (r < 0) r += order;
      return exp_table[r];
    endfunction

    function int log(int unsigned a);
      if (a == 0) begin
        $error("acf_gf: log of zero");
        return 0;
      end
      return log_table[a];
    endfunction
  endclass

  // Run-time code
  class acf_code;
    int n;
    int t;
    int limit;
    bit detect;

    function new(int n = 544, int t = 15, int limit = 15, bit detect = 0);
      this.n      = n;
      this.t      = t;
      this.limit  = limit;
      this.detect = detect;
    endfunction

    function bit legal(int lanes, int t_max, int n_max, bit detect_en);
      return t >= 1 && t <= t_max && n <= n_max && n > lanes * t &&
             limit >= 0 && limit <= t && (!detect || detect_en);
    endfunction

    function int beats(int lanes);
      return (n + lanes - 1) / lanes;
    endfunction

    function int pad(int lanes);
      return beats(lanes) * lanes - n;
    endfunction

    function string sprint();
      string text = $sformatf("n=%0d t=%0d limit=%0d", n, t, limit);
      if (detect) text = {text, " detect"};
      return text;
    endfunction
  endclass

  class acf_dec_result;
    bit corrected;
    int unsigned word[];
    int symbols;
    int bits;
    int f;
  endclass

  // Encoder, syndromes and errors-and-erasures decoder
  class acf_rs_model;
    acf_gf gf;
    int fcr;
    int lanes;

    // Generator of the last t used, as logs, highest degree first without the leading one
    protected int gen_t;
    protected int gen_log[];

    // Scratch, sized on first use of a larger code
    protected int nsym_alloc;
    protected int unsigned rem[];
    protected int unsigned synd[];
    protected int unsigned gam[];
    protected int unsigned rr[];
    protected int unsigned uu[];
    protected int unsigned lam[];
    protected int unsigned omg[];
    protected int unsigned psi[];
    protected int lam_log[];
    protected int errata_pos[];
    protected int errata_deg[];
    protected int unsigned errata_val[];

    function new(acf_gf gf, int fcr, int lanes);
      this.gf    = gf;
      this.fcr   = fcr;
      this.lanes = lanes;
      gen_t      = 0;
      nsym_alloc = 0;
    endfunction

    protected function void alloc(int nsym);
      if (nsym <= nsym_alloc) return;
      nsym_alloc = nsym;
      rem        = new[nsym];
      synd       = new[nsym];
      gam        = new[nsym + 1];
      rr         = new[2 * (nsym + 1)];
      uu         = new[2 * (nsym + 1)];
      lam        = new[nsym + 1];
      omg        = new[nsym + 1];
      psi        = new[nsym + 1];
      lam_log    = new[nsym + 1];
      errata_pos = new[nsym];
      errata_deg = new[nsym];
      errata_val = new[nsym];
    endfunction

    // g(x) = (x + alpha^FCR)(x + alpha^(FCR+1)) .. (x + alpha^(FCR+2t-1))
    protected function void make_generator(int t);
      int unsigned g[];
      int nsym = 2 * t;
      if (t == gen_t) return;
      g    = new[nsym + 1];
      g[0] = 1;
      for (int j = 0; j < nsym; j++) begin
        int unsigned root = gf.pow(fcr + j);
        g[j+1] = 0;
        for (int i = j + 1; i > 0; i--) g[i] = g[i] ^ gf.mul(g[i-1], root);
      end
      gen_log = new[nsym];
      for (int i = 0; i < nsym; i++) gen_log[i] = (g[i+1] == 0) ? -1 : gf.log_table[g[i+1]];
      gen_t = t;
    endfunction

    protected function bit check_code(acf_code c, int size, string what);
      if (c.t < 1 || c.n <= 2 * c.t || c.n > gf.order) begin
        $error("acf_rs_model: %s on unusable code %s", what, c.sprint());
        return 0;
      end
      if (size != c.n) begin
        $error("acf_rs_model: %s of %0d symbols under %s", what, size, c.sprint());
        return 0;
      end
      return 1;
    endfunction

    function void encode(acf_code c, int unsigned msg[], ref int unsigned cw[]);
      int nsym = 2 * c.t;
      int k = c.n - nsym;
      if (!check_code(c, msg.size() + nsym, "encode")) return;
      alloc(nsym);
      make_generator(c.t);
      if (cw.size() != c.n) cw = new[c.n];
      for (int j = 0; j < nsym; j++) rem[j] = 0;

      // Division by g(x), one message symbol at a time
      for (int i = 0; i < k; i++) begin
        int unsigned fb = msg[i] ^ rem[0];
        cw[i] = msg[i];
        if (fb == 0) begin
          for (int j = 0; j < nsym - 1; j++) rem[j] = rem[j+1];
          rem[nsym-1] = 0;
        end else begin
          int lf = gf.log_table[fb];
          for (int j = 0; j < nsym - 1; j++) begin
            rem[j] = rem[j+1] ^ ((gen_log[j] < 0) ? 0 : gf.exp_table[lf+gen_log[j]]);
          end
          rem[nsym-1] = (gen_log[nsym-1] < 0) ? 0 : gf.exp_table[lf+gen_log[nsym-1]];
        end
      end

      for (int j = 0; j < nsym; j++) cw[k+j] = rem[j];
    endfunction

    function void syndromes(acf_code c, int unsigned word[], ref int unsigned s[]);
      int nsym = 2 * c.t;
      if (!check_code(c, word.size(), "syndromes")) return;
      if (s.size() != nsym) s = new[nsym];
      for (int j = 0; j < nsym; j++) begin
        int step = (fcr + j) % gf.order;
        int unsigned acc = 0;
        for (int p = 0; p < c.n; p++) begin
          if (acc != 0) acc = gf.exp_table[gf.log_table[acc]+step];
          acc = acc ^ word[p];
        end
        s[j] = acc;
      end
    endfunction

    function bit detect(acf_code c, int unsigned rx[]);
      syndromes(c, rx, synd);
      for (int j = 0; j < 2 * c.t; j++) if (synd[j] != 0) return 1;
      return 0;
    endfunction

    function acf_dec_result decode(acf_code c, int unsigned rx[], bit erased[]);
      acf_dec_result res = new();
      int n = c.n;
      int nsym = 2 * c.t;
      int order = gf.order;
      int f;
      bit nonzero;
      int deg_g;
      int a, b;
      int deg_a, deg_b, deg_ua, deg_ub;
      int deg_lam, deg_psi;
      int roots;
      int changed_symbols, changed_bits, changed_errors;
      int unsigned lam0;

      res.word      = rx;
      res.corrected = 0;
      res.symbols   = 0;
      res.bits      = 0;
      res.f         = 0;
      if (!check_code(c, rx.size(), "decode")) return res;
      if (erased.size() != 0 && erased.size() != n) begin
        $error("acf_rs_model: %0d erasure flags for a word of %0d symbols", erased.size(), n);
        return res;
      end
      alloc(nsym);

      // Erasure count and locator
      f = 0;
      gam[0] = 1;
      for (int p = 0; p < erased.size(); p++) begin
        if (erased[p]) begin
          f++;
          if (f <= nsym) begin
            int unsigned x = gf.pow(n - 1 - p);
            errata_pos[f-1] = p;
            gam[f] = 0;
            for (int i = f; i > 0; i--) gam[i] = gam[i] ^ gf.mul(gam[i-1], x);
          end
        end
      end
      deg_g = (f <= nsym) ? f : nsym;
      res.f = f;

      // Nothing can lie within the radius once the erasures alone exceed it
      if (f > nsym || f > 2 * c.limit) return res;

      syndromes(c, rx, synd);
      nonzero = 0;
      for (int j = 0; j < nsym; j++) if (synd[j] != 0) nonzero = 1;
      if (!nonzero) begin
        res.corrected = 1;
        return res;
      end

      // Modified syndromes T(x) = S(x) Gamma(x) mod x^2t, into the second Euclid row
      a = 0;
      b = nsym + 1;
      for (int i = 0; i < nsym; i++) begin
        int unsigned acc = 0;
        for (int l = 0; l <= deg_g && l <= i; l++) acc = acc ^ gf.mul(synd[i-l], gam[l]);
        rr[b+i] = acc;
      end
      rr[b+nsym] = 0;

      // Euclid on x^2t and T(x), stopped once deg r < (2t + f) / 2
      for (int i = 0; i <= nsym; i++) begin
        rr[a+i] = 0;
        uu[a+i] = 0;
        uu[b+i] = 0;
      end
      rr[a+nsym] = 1;
      deg_a = nsym;
      deg_b = nsym - 1;
      while (deg_b >= 0 && rr[b+deg_b] == 0) deg_b--;
      uu[b]  = 1;
      deg_ua = -1;
      deg_ub = 0;
      while (2 * deg_b >= nsym + f) begin
        int lead_inv = order - gf.log_table[rr[b+deg_b]];
        int tmp;
        while (deg_a >= deg_b) begin
          int shift = deg_a - deg_b;
          int qlog = gf.log_table[rr[a+deg_a]] + lead_inv;
          for (int i = 0; i <= deg_b; i++) begin
            if (rr[b+i] != 0) rr[a+i+shift] ^= gf.exp_table[(qlog+gf.log_table[rr[b+i]])%order];
          end
          for (int i = 0; i <= deg_ub; i++) begin
            if (uu[b+i] != 0) uu[a+i+shift] ^= gf.exp_table[(qlog+gf.log_table[uu[b+i]])%order];
          end
          if (deg_ub + shift > deg_ua) deg_ua = deg_ub + shift;
          while (deg_a >= 0 && rr[a+deg_a] == 0) deg_a--;
        end
        while (deg_ua >= 0 && uu[a+deg_ua] == 0) deg_ua--;
        tmp = a;
        a = b;
        b = tmp;
        tmp = deg_a;
        deg_a = deg_b;
        deg_b = tmp;
        tmp = deg_ua;
        deg_ua = deg_ub;
        deg_ub = tmp;
      end

      // Error locator and evaluator, scaled so that Lambda(0) = 1
      lam0 = uu[b];
      if (lam0 == 0 || deg_ub < 0) return res;
      deg_lam = deg_ub;
      if (2 * deg_lam + f > 2 * c.limit) return res;
      for (int i = 0; i <= nsym; i++) begin
        lam[i] = (i <= deg_lam) ? gf.div(uu[b+i], lam0) : 0;
        omg[i] = (i <= deg_b) ? gf.div(rr[b+i], lam0) : 0;
      end

      // Root search over the n positions of the word
      roots = 0;
      if (deg_lam > 0) begin
        for (int i = 0; i <= deg_lam; i++) lam_log[i] = (lam[i] == 0) ? -1 : gf.log_table[lam[i]];
        for (int d = 0; d < n; d++) begin
          int unsigned sum = 0;
          for (int i = 0; i <= deg_lam; i++) begin
            if (lam_log[i] >= 0) begin
              sum = sum ^ gf.exp_table[lam_log[i]];
              lam_log[i] -= i;
              if (lam_log[i] < 0) lam_log[i] += order;
            end
          end
          if (sum == 0) begin
            int p = n - 1 - d;
            if ((erased.size() != 0 && erased[p]) || roots == deg_lam) return res;
            errata_pos[f+roots] = p;
            roots++;
          end
        end
      end
      if (roots != deg_lam) return res;

      // Errata locator Psi = Lambda Gamma
      deg_psi = deg_lam + f;
      for (int i = 0; i <= nsym; i++) psi[i] = 0;
      for (int i = 0; i <= deg_lam; i++) begin
        for (int l = 0; l <= deg_g; l++) psi[i+l] = psi[i+l] ^ gf.mul(lam[i], gam[l]);
      end

      // Forney, e = X^(1-FCR) Omega(1/X) / Psi'(1/X)
      for (int k = 0; k < deg_psi; k++) begin
        int d = n - 1 - errata_pos[k];
        int unsigned xinv = gf.pow(-d);
        int unsigned num = 0;
        int unsigned den = 0;
        int unsigned xp = 1;
        int unsigned xp_prev = 0;
        for (int i = 0; i <= nsym; i++) begin
          num = num ^ gf.mul(omg[i], xp);
          if (i % 2 == 1) den = den ^ gf.mul(psi[i], xp_prev);
          xp_prev = xp;
          xp = gf.mul(xp, xinv);
        end
        if (den == 0) return res;
        errata_deg[k] = d;
        errata_val[k] = gf.mul(gf.pow((1 - fcr) * d), gf.div(num, den));
      end

      // The corrected word must be a codeword
      for (int j = 0; j < nsym; j++) begin
        int unsigned acc = synd[j];
        for (int k = 0; k < deg_psi; k++) begin
          acc = acc ^ gf.mul(errata_val[k], gf.pow((fcr + j) * errata_deg[k]));
        end
        if (acc != 0) return res;
      end

      // Within the radius, counting only changed symbols outside the erasures
      changed_symbols = 0;
      changed_bits    = 0;
      changed_errors  = 0;
      for (int k = 0; k < deg_psi; k++) begin
        if (errata_val[k] != 0) begin
          changed_symbols++;
          changed_bits += $countones(errata_val[k]);
          if (k >= f) changed_errors++;
        end
      end
      if (2 * changed_errors + f > 2 * c.limit) return res;

      for (int k = 0; k < deg_psi; k++) res.word[errata_pos[k]] = rx[errata_pos[k]] ^ errata_val[k];
      res.corrected = 1;
      res.symbols   = changed_symbols;
      res.bits      = changed_bits;
      return res;
    endfunction
  endclass

endpackage
