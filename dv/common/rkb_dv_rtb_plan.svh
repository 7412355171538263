  // roles, record lines and slot valid bits of RTB events; an event with CTRL.rtb clear
  // takes LINE_BASE and LINE_STEP as zero and uses all 16 slots with its compound role
  localparam int unsigned RtbBit = 29;
  localparam int unsigned RtbSlots = 16;
  localparam int unsigned ImageLines = 256;
  localparam int RoleNone = 0;
  localparam int RoleFirst = 1;
  localparam int RoleAccumulate = 2;
  localparam int RoleLast = 3;
  localparam int NoRole = -1;

  typedef struct {
    int record_lines;
    int image_line[MaxLines];
    int flags[MaxLines];
    bit dropped[MaxLines];
    int dropped_count;
    bit group_invalid;
  } rtb_firing_t;

  function automatic bit rtb_set(event_words_t words);
    return words[EvCtrl][RtbBit];
  endfunction

  function automatic int rtb_line_base(event_words_t words);
    return rtb_set(words) ? int'(words[EvAngle][23:16]) : 0;
  endfunction

  function automatic int rtb_line_step(event_words_t words);
    return rtb_set(words) ? int'(words[EvAngle][28:24]) : 0;
  endfunction

  function automatic bit group_has_earlier(event_words_t words);
    return words[EvCtrl][10:9] == 2'(CompoundAccumulate) || words[EvCtrl][10:9] == 2'(CompoundLast);
  endfunction

  function automatic bit group_has_later(event_words_t words);
    return words[EvCtrl][10:9] == 2'(CompoundFirst) || words[EvCtrl][10:9] == 2'(CompoundAccumulate);
  endfunction

  function automatic bit line_has_earlier(event_words_t words, int line);
    return group_has_earlier(words) && line + rtb_line_step(words) <= ev_lines(words) - 1;
  endfunction

  function automatic bit line_has_later(event_words_t words, int line);
    return group_has_later(words) && line >= rtb_line_step(words);
  endfunction

  function automatic int line_role(event_words_t words, int line);
    case ({line_has_earlier(words, line), line_has_later(words, line)})
      2'b01: return RoleFirst;
      2'b11: return RoleAccumulate;
      2'b10: return RoleLast;
      default: return RoleNone;
    endcase
  endfunction

  // record lines are lines 0 to R - 1
  function automatic int record_line_count(event_words_t words);
    int lines;
    lines = ev_lines(words);
    if (!group_has_later(words)) return lines;
    return rtb_line_step(words) < lines ? rtb_line_step(words) : lines;
  endfunction

  function automatic int line_slot(event_words_t words, int line);
    return (rtb_line_base(words) + line) % RtbSlots;
  endfunction

  function automatic int image_line(event_words_t words, int line);
    return rtb_set(words) ? (rtb_line_base(words) + line) % ImageLines : line;
  endfunction

  // role of the line that uses a slot, NoRole for a slot the event leaves alone
  function automatic int slot_role(event_words_t words, int slot);
    if (!rtb_set(words)) return line_role(words, 0);
    for (int line = 0; line < ev_lines(words); line++)
      if (line_slot(words, line) == slot) return line_role(words, line);
    return NoRole;
  endfunction

  // header flags of a record line, without the cascade-sum flag
  function automatic int record_flags(event_words_t words, int line);
    return (line_has_earlier(words, line) ? 1 : 0) | (words[EvCtrl][28] ? 2 : 0);
  endfunction

  // the first slot of a firing: record lines of role last with a clear bit are dropped,
  // then a first event clears every bit and each slot used with role last loses its bit
  function automatic rtb_firing_t rtb_first_slot(event_words_t words, ref logic [RtbSlots-1:0] valid);
    rtb_firing_t plan;
    plan.record_lines = record_line_count(words);
    plan.dropped_count = 0;
    plan.group_invalid = 1'b0;
    for (int line = 0; line < int'(MaxLines); line++) begin
      plan.image_line[line] = image_line(words, line);
      plan.flags[line] = record_flags(words, line);
      plan.dropped[line] = line < plan.record_lines && line_role(words, line) == RoleLast &&
          !valid[line_slot(words, line)];
      if (plan.dropped[line]) plan.dropped_count++;
    end
    plan.group_invalid = plan.dropped_count != 0;
    if (words[EvCtrl][10:9] == 2'(CompoundFirst)) valid = '0;
    for (int slot = 0; slot < int'(RtbSlots); slot++)
      if (slot_role(words, slot) == RoleLast) valid[slot] = 1'b0;
    return plan;
  endfunction

  // a drain without an abort validates the slots used with role first
  function automatic void rtb_drain(event_words_t words, ref logic [RtbSlots-1:0] valid);
    for (int slot = 0; slot < int'(RtbSlots); slot++)
      if (slot_role(words, slot) == RoleFirst) valid[slot] = 1'b1;
  endfunction

  // an abort after the first slot sets GROUP_INVALID when a record line of role last
  // was still live
  function automatic bit rtb_abort_invalidates(event_words_t words, rtb_firing_t plan);
    for (int line = 0; line < plan.record_lines; line++)
      if (line_role(words, line) == RoleLast && !plan.dropped[line]) return 1'b1;
    return 1'b0;
  endfunction
