// CRC matrix testbench against register states from the CRC vector generator
module tb_link_crc;

  localparam integer LINE_W = 320;
  localparam integer CRC_W = 64;
  localparam integer FLIT_BEATS = 8;
  localparam integer SMALL_LINE_W = 32;
  localparam integer SMALL_CRC_W = 8;
  localparam integer SMALL_FLIT_BEATS = 2;

  // Default size, full beat and covered part of the last beat
  logic [CRC_W-1:0] full_in;
  logic [LINE_W-1:0] full_data;
  logic [CRC_W-1:0] full_out;
  logic [CRC_W-1:0] last_in;
  logic [LINE_W-CRC_W-1:0] last_data;
  logic [CRC_W-1:0] last_out;

  acf_link_crc #(
      .DATA_W(LINE_W),
      .CRC_W(CRC_W),
      .CRC_POLY(64'h42F0_E1EB_A9EA_3693)
  ) u_full (
      .crc_in (full_in),
      .data_in(full_data),
      .crc_out(full_out)
  );

  acf_link_crc #(
      .DATA_W(LINE_W - CRC_W),
      .CRC_W(CRC_W),
      .CRC_POLY(64'h42F0_E1EB_A9EA_3693)
  ) u_last (
      .crc_in (last_in),
      .data_in(last_data),
      .crc_out(last_out)
  );

  // Formal size, CRC-8
  logic [SMALL_CRC_W-1:0] small_full_in;
  logic [SMALL_LINE_W-1:0] small_full_data;
  logic [SMALL_CRC_W-1:0] small_full_out;
  logic [SMALL_CRC_W-1:0] small_last_in;
  logic [SMALL_LINE_W-SMALL_CRC_W-1:0] small_last_data;
  logic [SMALL_CRC_W-1:0] small_last_out;

  acf_link_crc #(
      .DATA_W(SMALL_LINE_W),
      .CRC_W(SMALL_CRC_W),
      .CRC_POLY(64'h07)
  ) u_small_full (
      .crc_in (small_full_in),
      .data_in(small_full_data),
      .crc_out(small_full_out)
  );

  acf_link_crc #(
      .DATA_W(SMALL_LINE_W - SMALL_CRC_W),
      .CRC_W(SMALL_CRC_W),
      .CRC_POLY(64'h07)
  ) u_small_last (
      .crc_in (small_last_in),
      .data_in(small_last_data),
      .crc_out(small_last_out)
  );

  int passed = 0;
  int failed = 0;
  int words = 0;
  int flits = 0;

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got === want) begin
      passed++;
    end else begin
      failed++;
      $error("%s: got %h, expected %h", what, got, want);
    end
  endtask

  // One update through the instance of the given size and width
  task automatic update(input string size, input bit last, input logic [63:0] state,
                        input logic [LINE_W-1:0] data, output logic [63:0] after);
    if (size == "default" && !last) begin
      full_in   = state;
      full_data = data;
      #1 after = full_out;
    end else if (size == "default") begin
      last_in   = state;
      last_data = data[LINE_W-CRC_W-1:0];
      #1 after = last_out;
    end else if (!last) begin
      small_full_in   = state[SMALL_CRC_W-1:0];
      small_full_data = data[SMALL_LINE_W-1:0];
      #1 after = small_full_out;
    end else begin
      small_last_in   = state[SMALL_CRC_W-1:0];
      small_last_data = data[SMALL_LINE_W-SMALL_CRC_W-1:0];
      #1 after = small_last_out;
    end
  endtask

  // Word and chain records of both sizes; the other records are skipped
  task automatic run_vectors(input string path);
    int fd;
    string kind;
    string size;
    string rest;
    int line_w;
    int flit_beats;
    int data_w;
    int beats;
    int crc_w;
    logic [63:0] state;
    logic [63:0] want;
    logic [63:0] after;
    logic [63:0] ones;
    logic [LINE_W-1:0] data;
    logic [LINE_W-1:0] flit_beat[FLIT_BEATS];
    logic [63:0] flit_state[FLIT_BEATS];

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    size = "";
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "vector file ends without an end record");
      if (kind == "end") break;

      if (kind == "size") begin
        if ($fscanf(fd, "%d %d %d", line_w, flit_beats, crc_w) != 3) $fatal(1, "short size record");
        if (line_w == LINE_W && flit_beats == FLIT_BEATS && crc_w == CRC_W) size = "default";
        else if (line_w == SMALL_LINE_W && flit_beats == SMALL_FLIT_BEATS && crc_w == SMALL_CRC_W)
          size = "formal";
        else $fatal(1, "vectors of an unknown size %0d %0d %0d", line_w, flit_beats, crc_w);
        ones = (64'd1 << crc_w) - 1;
        if (crc_w == 64) ones = '1;
      end else if (size == "") begin
        $fatal(1, "%s record ahead of the first size record", kind);
      end else if (kind == "word") begin
        if ($fscanf(fd, "%d %h %h %h", data_w, state, data, want) != 4)
          $fatal(1, "short word line");
        update(size, data_w != ((size == "default") ? LINE_W : SMALL_LINE_W), state, data, after);
        check($sformatf("%s word %0d (%0d bits)", size, words, data_w), after, want);
        words++;
      end else if (kind == "chain") begin
        beats = (size == "default") ? FLIT_BEATS : SMALL_FLIT_BEATS;
        for (int i = 0; i < beats; i++) void'($fscanf(fd, "%h", flit_beat[i]));
        for (int i = 0; i < beats; i++) void'($fscanf(fd, "%h", flit_state[i]));
        if ($fscanf(fd, "%h", want) != 1) $fatal(1, "short flit line");

        // chain the instances from all ones, as a receiver does
        state = ones;
        for (int i = 0; i < beats; i++) begin
          update(size, i == beats - 1, state, flit_beat[i], after);
          check($sformatf("%s flit %0d beat %0d", size, flits, i), after, flit_state[i]);
          state = after;
        end
        check($sformatf("%s flit %0d CRC", size, flits), state ^ ones, want);
        flits++;
      end else begin
        void'($fgets(rest, fd));
      end
    end
    $fclose(fd);
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    run_vectors(path);
    if (words == 0 || flits == 0) begin
      failed++;
      $error("vector file held %0d words and %0d flits", words, flits);
    end
    $display("tb_link_crc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_link_crc failed");
    $finish;
  end

endmodule
