// Word lists replayed through the receive port

package acf_top_tests_replay_pkg;

  timeunit 1ns; timeprecision 1ps;

  import acf_model_pkg::*;
  import acf_tb_pkg::*;
  import acf_top_tests_pkg::*;
  import acf_top_tests_stress_pkg::*;

  // Setup, wait state and completion of one APB write
  localparam int APB_WRITE_CYCLES = 3;

  // One line of a word list
  class acf_replay_line;
    int line;
    int gap;
    acf_code code;
    int k;
    int errors[$];
    int erasures[$];
    longint soc;
    longint write_done;
  endclass

  //--------------------------------------------------------------------
  // Replay of a word list, one word per line:
  //   gap n t limit mode k [err=P,P,...] [era=Q,Q,...]
  //--------------------------------------------------------------------
  class test_replay extends acf_stress_test;
    string path;
    acf_replay_line lines[$];
    bit file_ok;
    longint last_cycle;

    function new(acf_env env);
      super.new(env, "replay", 0);
      file_ok = 0;
      last_cycle = 0;
      if (!$value$plusargs("words=%s", path)) path = "";
      else file_ok = read_file();
      if (file_ok) file_ok = schedule();
    endfunction

    virtual function longint cycle_budget();
      return 100000 + last_cycle + 2 * LATENCY;
    endfunction

    function void file_error(int line, string msg);
      acf_log::error($sformatf("%s:%0d: %s", path, line, msg));
    endfunction

    // Whitespace-separated words of one line
    function void split(string text, ref string parts[$]);
      string part;
      part = "";
      for (int i = 0; i < text.len(); i++) begin
        byte ch;
        ch = text[i];
        if (ch == 8'd32 || ch == 8'd9 || ch == 8'd10 || ch == 8'd13) begin
          if (part.len() > 0) parts.push_back(part);
          part = "";
        end else begin
          part = {part, string'(ch)};
        end
      end
      if (part.len() > 0) parts.push_back(part);
    endfunction

    function bit is_number(string text);
      if (text.len() == 0) return 0;
      for (int i = 0; i < text.len(); i++) if (text[i] < "0" || text[i] > "9") return 0;
      return 1;
    endfunction

    function bit positions(int line, string list, int n, ref int values[$]);
      string parts[$];
      string part;
      part = "";
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          parts.push_back(part);
          part = "";
        end else begin
          part = {part, string'(list[i])};
        end
      end
      foreach (parts[i]) begin
        int p;
        if (!is_number(parts[i])) begin
          file_error(line, $sformatf("position '%s' is not a number", parts[i]));
          return 0;
        end
        p = parts[i].atoi();
        if (p >= n) begin
          file_error(line, $sformatf("position %0d is outside the word (n = %0d)", p, n));
          return 0;
        end
        values.push_back(p);
      end
      return 1;
    endfunction

    function bit parse_line(int number, string text, output acf_replay_line entry);
      string parts[$];
      int values[6];
      bit detect;
      entry = null;
      split(text, parts);
      if (parts.size() == 0) return 1;
      if (parts.size() < 6) begin
        file_error(number, "expected gap n t limit mode k");
        return 0;
      end
      foreach (values[i]) begin
        if (i == 4) continue;
        if (!is_number(parts[i])) begin
          file_error(number, $sformatf("field %0d ('%s') is not a number", i + 1, parts[i]));
          return 0;
        end
        values[i] = parts[i].atoi();
      end
      if (parts[4] == "correct") detect = 0;
      else if (parts[4] == "detect") detect = 1;
      else begin
        file_error(number, $sformatf("mode '%s' is neither correct nor detect", parts[4]));
        return 0;
      end
      entry = new();
      entry.line = number;
      entry.gap = values[0];
      entry.code = make_code(values[1], values[2], values[3], detect);
      entry.k = values[5];
      if (!code_legal(entry.code)) begin
        file_error(number, $sformatf("%s is not a legal code in this build", code_str(entry.code)));
        return 0;
      end
      if (entry.k < 1 || entry.k > beats_of(entry.code.n)) begin
        file_error(number, $sformatf(
                   "k = %0d, the code has %0d beats", entry.k, beats_of(entry.code.n)));
        return 0;
      end
      for (int i = 6; i < parts.size(); i++) begin
        string key;
        key = parts[i].substr(0, 3);
        if (parts[i].len() > 4 && key == "err=") begin
          if (!positions(
                  number, parts[i].substr(4, parts[i].len() - 1), entry.code.n, entry.errors
              ))
            return 0;
        end else if (parts[i].len() > 4 && key == "era=") begin
          if (!positions(
                  number, parts[i].substr(4, parts[i].len() - 1), entry.code.n, entry.erasures
              ))
            return 0;
        end else begin
          file_error(number, $sformatf("unknown field '%s'", parts[i]));
          return 0;
        end
      end
      return 1;
    endfunction

    function bit read_file();
      int fd, number;
      string text;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        acf_log::error($sformatf("replay: cannot open word list %s", path));
        return 0;
      end
      number = 0;
      while ($fgets(
          text, fd
      ) > 0) begin
        acf_replay_line entry;
        int hash;
        number++;
        hash = -1;
        for (int i = 0; i < text.len(); i++)
        if (text[i] == "#") begin
          hash = i;
          break;
        end
        if (hash == 0) continue;
        if (hash > 0) text = text.substr(0, hash - 1);
        if (!parse_line(number, text, entry)) begin
          $fclose(fd);
          return 0;
        end
        if (entry != null) lines.push_back(entry);
      end
      $fclose(fd);
      if (lines.size() == 0) begin
        acf_log::error($sformatf("replay: %s holds no word", path));
        return 0;
      end
      if (lines[$].k != beats_of(lines[$].code.n)) begin
        file_error(lines[$].line, "the last word of the list cannot be cut");
        return 0;
      end
      return 1;
    endfunction

    // Cycle of every SOC from the gaps and beat counts, and the cycle in
    // which each code write must complete. A write that completes in the
    // previous word's SOC cycle still applies to this word, so the window
    // runs from that SOC to the cycle before this word's SOC.
    function bit schedule();
      longint soc, previous_done;
      soc = APB_WRITE_CYCLES + lines[0].gap;
      previous_done = -1000;
      foreach (lines[i]) begin
        acf_replay_line entry;
        entry = lines[i];
        if (i > 0) soc += lines[i-1].k + entry.gap;
        entry.soc = soc;
        entry.write_done = -1;
        if (i > 0 && !same_code(entry.code, lines[i-1].code)) begin
          longint earliest;
          earliest = lines[i-1].soc;
          if (previous_done + APB_WRITE_CYCLES > earliest)
            earliest = previous_done + APB_WRITE_CYCLES;
          if (earliest > soc - 1) begin
            file_error(entry.line, $sformatf(
                       "the change to %s needs an RX_CODE write completing in cycles %0d to %0d of the list, but the write before it completes in cycle %0d and each write takes %0d cycles",
                       code_str(
                           entry.code
                       ),
                       lines[i-1].soc,
                       soc - 1,
                       previous_done,
                       APB_WRITE_CYCLES
                       ));
            return 0;
          end
          entry.write_done = earliest;
          previous_done = earliest;
        end
      end
      last_cycle = lines[$].soc + lines[$].k;
      return 1;
    endfunction

    function acf_word build(acf_replay_line entry);
      acf_word w;
      w = env.channel.new_word(entry.code);
      foreach (entry.errors[i]) env.channel.hit(w, entry.errors[i]);
      foreach (entry.erasures[i]) begin
        w.erased[entry.erasures[i]] = 1;
        w.rx[entry.erasures[i]] = env.rng.symbol();
      end
      w.cut_beats = entry.k;
      w.pattern   = $sformatf("line %0d", entry.line);
      w.count();
      return w;
    endfunction

    // Both ports in one loop, so that every beat and write lands in the
    // cycle the schedule gives it
    task drive(acf_word words[$], output longint base);
      virtual acf_rx_in_if rx;
      virtual acf_apb_if   apb;
      int word, beat, writer;
      rx = env.rx_in_vif;
      apb = env.apb_vif;
      word = 0;
      beat = 0;
      writer = 0;
      while (writer < lines.size() && lines[writer].write_done < 0) writer++;
      base = -1;
      for (longint cycle = 0; cycle < last_cycle; cycle++) begin
        @(negedge rx.clk);

        // Receive beat
        if (word < lines.size() && cycle == lines[word].soc + beat) begin
          if (beat == 0) env.sb.sent_queue.push_back(words[word]);
          rx.valid = 1;
          rx.soc   = (beat == 0);
          rx.data  = words[word].beat_data(beat);
          rx.erase = words[word].beat_erase(beat);
          beat++;
          if (beat == lines[word].k) begin
            word++;
            beat = 0;
          end
        end else begin
          env.rx.junk();
        end

        // Code write, setup two cycles before it completes
        if (writer < lines.size() && cycle >= lines[writer].write_done - 2) begin
          apb.psel = 1;
          apb.penable = (cycle != lines[writer].write_done - 2);
          apb.pwrite = 1;
          apb.paddr = REG_RX_CODE;
          apb.pwdata = code_to_reg(lines[writer].code);
          apb.pstrb = 4'hF;
          apb.pprot = 3'b010;
        end else begin
          env.apb.release_bus();
        end

        @(posedge rx.clk);
        if (cycle == 0) begin
          #(RELEASE_DELAY);
          base = acf_log::cycle;
        end
        if (writer < lines.size() && cycle == lines[writer].write_done - 1)
          check(apb.pready !== 1'b1, $sformatf(
                "line %0d: RX_CODE write completed without its wait state", lines[writer].line));
        if (writer < lines.size() && cycle == lines[writer].write_done) begin
          check(apb.pready === 1'b1, $sformatf(
                "line %0d: RX_CODE write did not complete in cycle %0d",
                lines[writer].line,
                base + cycle
                ));
          writer++;
          while (writer < lines.size() && lines[writer].write_done < 0) writer++;
        end
      end
      @(negedge rx.clk);
      env.rx.junk();
      env.apb.release_bus();
    endtask

    virtual task run();
      acf_word words[$];
      longint base;
      int first;
      if (!file_ok) begin
        if (path == "") acf_log::error("replay: give a word list with +words=FILE");
        return;
      end
      env.wait_cycles(2);
      if (!same_code(lines[0].code, env.sb.next_code())) env.set_code(lines[0].code);
      env.wait_cycles(2);
      foreach (lines[i]) words.push_back(build(lines[i]));
      env.sb.keep_finished = 1;
      first = env.sb.finished.size();
      drive(words, base);
      env.drain();

      // Every word framed as planned and decoded under its own code
      check(env.sb.finished.size() - first == lines.size(), $sformatf(
            "%0d words left for %0d in the list", env.sb.finished.size() - first, lines.size()));
      foreach (lines[i]) begin
        acf_exp_word x;
        if (first + i >= env.sb.finished.size()) break;
        x = env.sb.finished[first+i];
        check(x.in_cycle[0] == base + lines[i].soc, $sformatf(
              "line %0d: SOC in cycle %0d, planned for %0d",
              lines[i].line,
              x.in_cycle[0],
              base + lines[i].soc
              ));
        check(x.k() == lines[i].k && x.cut == (lines[i].k < beats_of(lines[i].code.n)), $sformatf(
              "line %0d: %0d beats framed, cut %0b", lines[i].line, x.k(), x.cut));
        check(same_code(x.code, lines[i].code), $sformatf(
              "line %0d: decoded under %s, listed %s",
              lines[i].line,
              code_str(
                  x.code
              ),
              code_str(
                  lines[i].code
              )
              ));
        check(x.source == words[i], $sformatf(
              "line %0d: output matched to another word", lines[i].line));
      end
      $display("replay %s: %0d words, %0d code writes, %0d cycles of input", path, lines.size(),
               count_writes(), last_cycle);
      env.read_counters();
      finish_run();
    endtask

    function int count_writes();
      int writes;
      writes = 0;
      foreach (lines[i]) if (lines[i].write_done >= 0) writes++;
      return writes;
    endfunction
  endclass

  function automatic acf_test create_replay_test(string name, acf_env env);
    test_replay replay;
    case (name)
      "replay": begin
        replay = new(env);
        return replay;
      end
      default: return null;
    endcase
  endfunction

endpackage
