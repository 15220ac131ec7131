// Top-level testbench types: check counts, memory image and expected results

`include "anm_defs.vh"

package anm_tb_pkg;

  localparam int BEAT_BYTES = 32;
  localparam logic [255:0] FILL_BEAT = {32{8'hA5}};
  localparam int MAX_PRINTED = 200;
  localparam int SHOWN_PER_KIND = 8;

  // Check counts

  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned printed = 0;

  function automatic void fail(string what);
    failed++;
    if (printed < MAX_PRINTED) begin
      $display("FAIL %s", what);
    end else if (printed == MAX_PRINTED) begin
      $display("FAIL (further failures counted, not printed)");
    end
    printed++;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  // Character codes rather than escapes, which not every simulator reads alike
  function automatic bit blank(byte character);
    return character == 8'd32 || character == 8'd9 || character == 8'd10 || character == 8'd13;
  endfunction

  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    while (first <= last && blank(text[first])) first++;
    while (last >= first && blank(text[last])) last--;
    if (last < first) return "";
    return text.substr(first, last);
  endfunction

  typedef string words_t[$];

  // Whitespace-separated words. Scanning is done here because simulators
  // disagree on what $sscanf returns when a line has fewer fields.
  function automatic words_t split(string text);
    words_t words;
    int start = -1;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || blank(text[i])) begin
        if (start >= 0) words.push_back(text.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
    return words;
  endfunction

  // Set by the parsers below on a malformed word. Callers clear it, parse
  // every field with plain statements and test it once, because a function
  // with side effects inside a && chain is not skipped by every simulator.
  bit parse_error = 1'b0;

  // Hex without 0x, at most 64 digits. Digits are gathered eight at a time
  // in a word, because a shift of the 256-bit value per digit dominated the
  // loading of large memory images.
  function automatic logic [255:0] hex_value(string word);
    logic [255:0] value = '0;
    logic [31:0] group = '0;
    int grouped = 0;
    byte character;
    if (word.len() == 0 || word.len() > 64) parse_error = 1'b1;
    for (int i = 0; i < word.len(); i++) begin
      character = word[i];
      group = group << 4;
      if (character >= "0" && character <= "9") group[3:0] = 4'(int'(character) - "0");
      else if (character >= "a" && character <= "f") group[3:0] = 4'(int'(character) - "a" + 10);
      else if (character >= "A" && character <= "F") group[3:0] = 4'(int'(character) - "A" + 10);
      else parse_error = 1'b1;
      grouped++;
      if (grouped == 8) begin
        value = {value[223:0], group};
        group = '0;
        grouped = 0;
      end
    end
    if (grouped != 0) value = (value << (4 * grouped)) | 256'(group);
    return value;
  endfunction

  function automatic longint decimal_value(string word);
    longint value = 0;
    byte character;
    if (word.len() == 0 || word.len() > 18) parse_error = 1'b1;
    for (int i = 0; i < word.len(); i++) begin
      character = word[i];
      if (character < "0" || character > "9") parse_error = 1'b1;
      else value = value * 10 + longint'(character) - 64'd48;
    end
    return value;
  endfunction

  // Memory image, keyed by beat address (byte address / 32)

  // Classes shared by the testbench modules live in this package file
  /* verilator lint_off DECLFILENAME */
  class anm_mem_image;
    logic [255:0] beats[longint unsigned];
    logic [ 31:0] written[longint unsigned];

    function logic [255:0] read(longint unsigned beat);
      if (beats.exists(beat)) return beats[beat];
      return FILL_BEAT;
    endfunction

    function void write(longint unsigned beat, logic [255:0] data, logic [31:0] strobe);
      logic [255:0] word = read(beat);
      logic [ 31:0] mask = 32'h0;
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (strobe[b]) word[8*b+:8] = data[8*b+:8];
      end
      beats[beat] = word;
      if (written.exists(beat)) mask = written[beat];
      written[beat] = mask | strobe;
    endfunction

    // Beats listed in the file, or -1 when it cannot be read
    function int load_hex(string path);
      int fd;
      int count = 0;
      int line_number = 0;
      string line;
      words_t words;
      logic [255:0] addr;
      logic [255:0] data;

      fd = $fopen(path, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return -1;
      end
      while ($fgets(
          line, fd
      ) != 0) begin
        line_number++;
        words = split(line);
        if (words.size() == 0 || words[0][0] == "#") continue;
        parse_error = words.size() != 2 || words[0].len() != 10 || words[1].len() != 64;
        if (!parse_error) begin
          addr = hex_value(words[0]);
          data = hex_value(words[1]);
        end
        if (parse_error || addr[4:0] != 5'd0 || (addr >> `ANM_ADDR_W) != 0) begin
          fail($sformatf("%s line %0d is not a beat: %s", path, line_number, trim(line)));
          $fclose(fd);
          return -1;
        end
        beats[longint'(addr>>5)] = data;
        count++;
      end
      $fclose(fd);
      return count;
    endfunction
  endclass

  // Expected memory, from expect.txt. M lines compare the bytes under a mask,
  // REC lines a record with its tolerances, and A lines only allow writes to
  // the bytes of their mask (clutter words a job may or may not have written).

  typedef struct {
    longint unsigned addr;
    logic [255:0] data;
    logic [255:0] mask;
    int line_number;
  } expect_beat_t;

  typedef struct {
    string name;
    int msb;
    int lsb;
  } record_field_t;

  class anm_expect;
    expect_beat_t masked[$];
    expect_beat_t records[$];
    logic [31:0] allowed[longint unsigned];

    local function void allow(longint unsigned beat, logic [255:0] mask);
      logic [31:0] bytes = 32'h0;
      for (int b = 0; b < BEAT_BYTES; b++) bytes[b] = |mask[8*b+:8];
      if (allowed.exists(beat)) bytes |= allowed[beat];
      allowed[beat] = bytes;
    endfunction

    // Lines read, or -1 when the file cannot be read
    function int load(string file);
      int fd;
      int line_number = 0;
      string line;
      words_t words;
      logic [255:0] addr;
      bit ok;
      expect_beat_t entry;

      fd = $fopen(file, "r");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", file));
        return -1;
      end
      while ($fgets(
          line, fd
      ) != 0) begin
        line_number++;
        words = split(line);
        if (words.size() == 0 || words[0][0] == "#") continue;
        entry.line_number = line_number;
        entry.mask = '1;
        parse_error = words.size() < 3 || words[1].len() != 10 || words[2].len() != 64;
        if (!parse_error) begin
          addr = hex_value(words[1]);
          entry.data = hex_value(words[2]);
        end
        ok = !parse_error && addr[4:0] == 5'd0 && (addr >> `ANM_ADDR_W) == 0;
        entry.addr = longint'(addr);
        if (ok && words[0] == "M") begin
          ok = words.size() == 4 && words[3].len() == 64;
          if (ok) entry.mask = hex_value(words[3]);
          ok = ok && !parse_error;
          if (ok) masked.push_back(entry);
        end else if (ok && words[0] == "REC" && words.size() == 3) begin
          records.push_back(entry);
        end else if (ok && words[0] == "A" && words.size() == 3) begin
          entry.mask = entry.data;
        end else begin
          ok = 1'b0;
        end
        if (!ok) begin
          fail($sformatf("%s line %0d not understood: %s", file, line_number, trim(line)));
          $fclose(fd);
          return -1;
        end
        allow(entry.addr >> 5, entry.mask);
      end
      $fclose(fd);
      return masked.size() + records.size();
    endfunction

    // Fields compared exactly, with the bits between them as "unused"
    local function void exact_fields(ref record_field_t fields[$]);
      fields = '{
          '{"range", 9, 0},
          '{"doppler", 24, 16},
          '{"look mask", 51, 48},
          '{"participating looks", 54, 52},
          '{"NOISE_ZERO", 56, 56},
          '{"CUT_ZERO", 57, 57},
          '{"fused power high", 61, 60},
          '{"fused power low", 127, 96},
          '{"CUT look 0", 159, 128},
          '{"CUT look 1", 191, 160},
          '{"CUT look 2", 223, 192},
          '{"CUT look 3", 255, 224}
      };
    endfunction

    // Empty when the record matches, else the names of the fields that differ
    function string compare_record(logic [255:0] got, logic [255:0] want);
      record_field_t fields[$];
      logic [255:0] covered = '0;
      logic [255:0] unused;
      string differ = "";
      int snr_tolerance;
      int got_value;
      int want_value;

      exact_fields(fields);
      foreach (fields[i]) begin
        for (int b = fields[i].lsb; b <= fields[i].msb; b++) covered[b] = 1'b1;
        for (int b = fields[i].lsb; b <= fields[i].msb; b++) begin
          if (got[b] !== want[b]) begin
            differ = {differ, " ", fields[i].name};
            break;
          end
        end
      end

      // SNR and offsets carry a tolerance; the special SNR codes do not
      covered[`ANM_REC_SNR] = '1;
      covered[`ANM_REC_ROFF] = '1;
      covered[`ANM_REC_DOFF] = '1;
      snr_tolerance = (want[`ANM_REC_NOISE_ZERO] || want[`ANM_REC_CUT_ZERO]) ? 0 : 2;
      got_value = int'($signed(got[`ANM_REC_SNR]));
      want_value = int'($signed(want[`ANM_REC_SNR]));
      if ($isunknown(
              got[`ANM_REC_SNR]
          ) || got_value - want_value > snr_tolerance ||
              want_value - got_value > snr_tolerance) begin
        differ = {differ, $sformatf(" SNR(%0d vs %0d)", got_value, want_value)};
      end
      got_value  = int'($signed(got[`ANM_REC_ROFF]));
      want_value = int'($signed(want[`ANM_REC_ROFF]));
      if ($isunknown(
              got[`ANM_REC_ROFF]
          ) || got_value - want_value > 8 || want_value - got_value > 8) begin
        differ = {differ, $sformatf(" range offset(%0d vs %0d)", got_value, want_value)};
      end
      got_value  = int'($signed(got[`ANM_REC_DOFF]));
      want_value = int'($signed(want[`ANM_REC_DOFF]));
      if ($isunknown(
              got[`ANM_REC_DOFF]
          ) || got_value - want_value > 8 || want_value - got_value > 8) begin
        differ = {differ, $sformatf(" Doppler offset(%0d vs %0d)", got_value, want_value)};
      end

      unused = ~covered;
      if (((got ^ want) & unused) !== '0) differ = {differ, " unused bits"};
      return differ;
    endfunction

    // One check per expected beat and one for stray writes. Only the first
    // few differences of each kind are printed, the rest are counted.
    function void compare(anm_mem_image image, string when, bit check_strays = 1'b1);
      logic [255:0] got;
      string differ;
      int beat_errors = 0;
      int record_errors = 0;
      int stray_beats = 0;
      logic [31:0] stray;

      foreach (masked[i]) begin
        got = image.read(masked[i].addr >> 5);
        if (((got ^ masked[i].data) & masked[i].mask) === '0) begin
          passed++;
        end else if (beat_errors++ < SHOWN_PER_KIND) begin
          fail($sformatf(
               "%s: memory %010h (expect line %0d)\n  got  %064h\n  want %064h\n  mask %064h",
               when,
               masked[i].addr,
               masked[i].line_number,
               got,
               masked[i].data,
               masked[i].mask
               ));
        end else begin
          failed++;
        end
      end

      foreach (records[i]) begin
        got = image.read(records[i].addr >> 5);
        differ = compare_record(got, records[i].data);
        if (differ == "") begin
          passed++;
        end else if (record_errors++ < SHOWN_PER_KIND) begin
          fail($sformatf(
               "%s: record %010h (expect line %0d) differs in%s\n  got  %064h\n  want %064h",
               when,
               records[i].addr,
               records[i].line_number,
               differ,
               got,
               records[i].data
               ));
        end else begin
          failed++;
        end
      end

      foreach (image.written[beat]) begin
        if (!check_strays) break;
        stray = image.written[beat];
        if (allowed.exists(beat)) stray &= ~allowed[beat];
        if (stray != 32'h0) begin
          if (stray_beats < SHOWN_PER_KIND) begin
            $display("FAIL %s: stray write at %010h, byte strobes %08h", when, beat << 5, stray);
          end
          stray_beats++;
        end
      end
      if (check_strays) begin
        check(stray_beats == 0, $sformatf(
              "%s: %0d beats written outside the expected masks", when, stray_beats));
      end

      if (beat_errors > SHOWN_PER_KIND || record_errors > SHOWN_PER_KIND) begin
        $display("FAIL %s: %0d memory beats and %0d records differ in all", when, beat_errors,
                 record_errors);
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */

endpackage
