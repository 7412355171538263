module rkb_dv_ring_checker
  import rkb_pkg::*;
  import rkb_dv_pkg::*;
#(
  parameter int unsigned MemoryId = 0
) ();

  typedef struct {
    int event_index;
    int line;
    int firing;
    int flags;
    longint frame;
    int angle;
    int count;
    int first_sample;
  } record_t;

  localparam int unsigned ReferenceWordsPerSample = 4;
  localparam real ReferenceScale = 65536.0;

  record_t expected_q[$];
  longint unsigned ring_base = 0;
  int unsigned ring_size = 0;
  int unsigned read_offset = 0;
  longint unsigned next_sequence = 0;
  int unsigned records = 0;
  int unsigned errors = 0;

  // model reference samples, consumed in record order
  logic [31:0] reference_words[$];
  int unsigned reference_index = 0;
  bit have_reference = 1'b0;
  real signal_power = 0.0;
  real error_power = 0.0;
  real worst_record_db = 1.0e9;
  longint unsigned compared_samples = 0;

  // +ring_dump=<file> writes every checked sample as record, depth, I, Q for diagnosis
  int dump_fd = 0;
  string dump_path;

  initial begin
    if ($value$plusargs("ring_dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");
  end

  function automatic void fail(string message);
    errors++;
    dv_error({"ring: ", message});
  endfunction

  function automatic void configure(longint unsigned base, int unsigned size);
    ring_base = base;
    ring_size = size;
    read_offset = 0;
  endfunction

  function automatic void expect_record(int event_index, int line, int firing, int flags,
                                        longint frame, int angle, int count, int first_sample);
    expected_q.push_back('{event_index: event_index, line: line, firing: firing, flags: flags,
                           frame: frame, angle: angle, count: count,
                           first_sample: first_sample});
  endfunction

  function automatic int load_reference(string path);
    int words;
    words = read_hex_words(path, reference_words);
    have_reference = words > 0;
    reference_index = 0;
    return words;
  endfunction

  function automatic logic [31:0] ring_word(int unsigned offset);
    return memory_read_word(MemoryId, ring_base + longint'(offset) % longint'(ring_size));
  endfunction

  function automatic bit ring_written(int unsigned offset);
    return memory_written(MemoryId, ring_base + longint'(offset) % longint'(ring_size));
  endfunction

  function automatic real power_db(real signal, real noise);
    if (noise <= 0.0) return 999.0;
    if (signal <= 0.0) return -999.0;
    return 10.0 * $log10(signal / noise);
  endfunction

  function automatic real reference_value(int unsigned index);
    logic [63:0] fixed;
    fixed = {reference_words[index], reference_words[index+1]};
    return real'($signed(fixed)) / ReferenceScale;
  endfunction

  function automatic void check_samples(int unsigned offset, int count);
    real record_signal;
    real record_error;
    real ref_i;
    real ref_q;
    real out_i;
    real out_q;
    real db;
    record_signal = 0.0;
    record_error = 0.0;
    for (int s = 0; s < count; s++) begin
      if (!ring_written(offset + RecordHeaderBytes + 8 * s))
        fail($sformatf("record at 0x%0h: sample %0d never written", offset, s));
      if (dump_fd != 0)
        $fdisplay(dump_fd, "%0d %0d %0d %0d", records, s,
                  $signed(ring_word(offset + RecordHeaderBytes + 8 * s)),
                  $signed(ring_word(offset + RecordHeaderBytes + 8 * s + 4)));
      if (!have_reference) continue;
      if (reference_index + ReferenceWordsPerSample > reference_words.size()) begin
        fail("more samples than the reference holds");
        have_reference = 1'b0;
        continue;
      end
      ref_i = reference_value(reference_index);
      ref_q = reference_value(reference_index + 2);
      reference_index += ReferenceWordsPerSample;
      out_i = signed_word(ring_word(offset + RecordHeaderBytes + 8 * s));
      out_q = signed_word(ring_word(offset + RecordHeaderBytes + 8 * s + 4));
      record_signal += ref_i * ref_i + ref_q * ref_q;
      record_error += (out_i - ref_i) * (out_i - ref_i) + (out_q - ref_q) * (out_q - ref_q);
      compared_samples++;
    end
    if (have_reference) begin
      db = power_db(record_signal, record_error);
      if (db < worst_record_db) worst_record_db = db;
      signal_power += record_signal;
      error_power += record_error;
      $display("ring: record %0d error power %0.1f dB below signal", records, db);
    end
    if (dump_fd != 0) begin
      $fflush(dump_fd);
    end
  endfunction

  function automatic void check_record(int unsigned offset, logic [31:0] header[HeaderWords]);
    record_t want;
    int count;
    int units;
    if (expected_q.size() == 0) begin
      fail($sformatf("unexpected record at offset 0x%0h", offset));
      return;
    end
    want = expected_q.pop_front();
    count = int'(header[4][31:16]);
    units = int'(header[5][31:16]);
    if (header[0] != RecordMagic) fail($sformatf("offset 0x%0h: magic 0x%08h", offset, header[0]));
    if (int'(header[1][7:0]) != want.event_index || int'(header[1][15:8]) != want.line ||
        int'(header[1][23:16]) != want.firing || int'(header[1][31:24]) != want.flags)
      fail($sformatf("offset 0x%0h: word 1 0x%08h, expected event %0d line %0d firing %0d flags %0h",
                     offset, header[1], want.event_index, want.line, want.firing, want.flags));
    if (header[2] != 32'(next_sequence))
      fail($sformatf("offset 0x%0h: sequence %0d, expected %0d", offset, header[2],
                     next_sequence));
    if (longint'(header[3]) != want.frame)
      fail($sformatf("offset 0x%0h: frame %0d, expected %0d", offset, header[3], want.frame));
    if (int'($signed(header[4][15:0])) != want.angle || count != want.count)
      fail($sformatf("offset 0x%0h: word 4 0x%08h, expected angle %0d count %0d", offset,
                     header[4], want.angle, want.count));
    if (int'(header[5][15:0]) != want.first_sample || units != int'(record_units(want.count)))
      fail($sformatf("offset 0x%0h: word 5 0x%08h, expected d_0 %0d length %0d", offset,
                     header[5], want.first_sample, record_units(want.count)));
    for (int k = 6; k < HeaderWords; k++)
      if (header[k] != '0) fail($sformatf("offset 0x%0h: header word %0d 0x%08h", offset, k,
                                          header[k]));
    next_sequence++;
    check_samples(offset, want.count);
    for (int b = RecordHeaderBytes + 8 * want.count; b < RecordAlignBytes * units; b += 4)
      if (ring_word(offset + b) != '0) fail($sformatf("offset 0x%0h: padding at +%0d", offset, b));
  endfunction

  // parses every record from the last read offset up to ring_write, returns the records parsed
  function automatic int unsigned check_until(int unsigned ring_write);
    logic [31:0] header[HeaderWords];
    int unsigned parsed;
    int unsigned length;
    int unsigned span;
    parsed = 0;
    while (read_offset != ring_write) begin
      for (int k = 0; k < HeaderWords; k++) header[k] = ring_word(read_offset + 4 * k);
      if (!ring_written(read_offset)) fail($sformatf("offset 0x%0h: header never written",
                                                     read_offset));
      length = RecordAlignBytes * int'(header[5][31:16]);
      span = (ring_write + ring_size - read_offset) % ring_size;
      if (length == 0 || length > span) begin
        fail($sformatf("offset 0x%0h: record length %0d bytes, %0d left to the write offset",
                       read_offset, length, span));
        read_offset = ring_write;
        break;
      end
      check_record(read_offset, header);
      records++;
      parsed++;
      read_offset = (read_offset + length) % ring_size;
    end
    return parsed;
  endfunction

  // returns the number of errors so far
  function automatic int unsigned report(real target_db = 66.0);
    real total_db;
    if (expected_q.size() != 0)
      fail($sformatf("%0d expected records never seen", expected_q.size()));
    $display("ring: %0d records checked, next sequence %0d", records, next_sequence);
    if (have_reference) begin
      total_db = power_db(signal_power, error_power);
      $display("ring: %0d samples compared, error power %0.1f dB below signal (worst record %0.1f dB, target %0.1f dB)",
               compared_samples, total_db, worst_record_db, target_db);
      if (total_db < target_db) fail("accuracy target missed");
    end else begin
      $display("ring: no model reference, samples not compared");
    end
    return errors;
  endfunction

endmodule
