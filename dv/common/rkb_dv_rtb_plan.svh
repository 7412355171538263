  // record lines of one RTB firing at its first slot, from the slot valid bits
  localparam int unsigned RtbBit = 29;
  localparam int unsigned RtbSlots = NumSlots;

  typedef struct {
    int record_lines;
    int image_line[MaxLines];
    int flags[MaxLines];
    bit dropped[MaxLines];
    int dropped_count;
    bit group_invalid;
    bit last_kept;
  } rtb_firing_t;

  function automatic rtb_firing_t rtb_first_slot(event_words_t words, ref logic [RtbSlots-1:0] valid);
    rtb_firing_t plan;
    logic [MaxLines-1:0] allocated;
    int dropped;
    bit last_kept;
    plan.record_lines = record_lines(words);
    first_slot_lines(words, valid, allocated, dropped, last_kept);
    for (int line = 0; line < int'(MaxLines); line++) begin
      plan.image_line[line] = header_line(words, line);
      plan.flags[line] = record_flags(words, line);
      plan.dropped[line] = line < plan.record_lines && !allocated[line];
    end
    plan.dropped_count = dropped;
    plan.group_invalid = dropped != 0;
    plan.last_kept = last_kept;
    return plan;
  endfunction

  function automatic void rtb_drain(event_words_t words, ref logic [RtbSlots-1:0] valid);
    drain_lines(words, 1'b0, valid);
  endfunction

  // an aborted firing sets GROUP_INVALID when it has a record line of role last, whether
  // the abort comes before its first slot or after it
  function automatic bit rtb_abort_invalidates(event_words_t words);
    for (int line = 0; line < record_lines(words); line++)
      if (line_role(words, line) == CompoundLast) return 1'b1;
    return 1'b0;
  endfunction
