package rkb_dv_pkg;

  import rkb_pkg::*;

  // accuracy timing setup
  localparam int unsigned CorePeriodPs = 2352;
  localparam int unsigned AfePeriodPs = CyclesPerFrame * CorePeriodPs;
  localparam int unsigned AfePhasePs = CorePeriodPs / 2;

  // test-pattern steps of the ingress checker
  function automatic logic [13:0] ramp_next(logic [13:0] sample);
    return sample + 14'd1;
  endfunction

  function automatic logic [13:0] lfsr_next(logic [13:0] sample);
    return {sample[12:0], sample[13] ^ sample[12] ^ sample[11] ^ sample[1]};
  endfunction

  // trigger to first pulse, in core cycles
  localparam longint unsigned SoftTriggerToPulse = 66;
  localparam longint unsigned ExternalTriggerToPulse = 67;
  localparam longint unsigned TimerArmToPulse = 66;
  localparam longint unsigned CascadeStartToPulse = 65;

  // receive timeline, in core cycles
  localparam int unsigned CrossingCycles = 3;
  localparam int unsigned SlotLaunchCycles = 3;
  localparam int unsigned FrameToFifoCycles = 90;
  localparam int unsigned FiringDrainCycles = 86;
  localparam int unsigned SpuCycles = 20;

  localparam longint unsigned CommitSwapCycles = 2;
  localparam longint unsigned FrameEntryDelay = 2;
  localparam int unsigned NoFrameAbortCycles = 11;
  localparam int unsigned FrameGapLimit = 12;
  localparam int unsigned PrepareMaxCycles = 1000;
  localparam int unsigned TableAccessMaxCycles = 8;
  localparam int unsigned RegReadWaitCycles = 1;
  localparam longint unsigned EventClearCycles = 4200;
  localparam logic [31:0] RecordMagic = 32'h524B_4231;
  localparam int unsigned RecordAlignBytes = 64;
  localparam int unsigned HeaderWords = RecordHeaderBytes / 4;

  // CMD bits
  localparam logic [31:0] CmdArm = 32'h01;
  localparam logic [31:0] CmdStop = 32'h02;
  localparam logic [31:0] CmdCommit = 32'h04;
  localparam logic [31:0] CmdSoftTrigger = 32'h08;
  localparam logic [31:0] CmdRingRearm = 32'h10;

  // STATUS bits
  localparam int unsigned StatusRunning = 0;
  localparam int unsigned StatusCommitPending = 1;
  localparam int unsigned StatusActiveBank = 2;
  localparam int unsigned StatusInFlight = 3;
  localparam int unsigned StatusDmaStopped = 4;

  // interrupt bits
  localparam int unsigned IntFrameDone = 0;
  localparam int unsigned IntEventDone = 1;
  localparam int unsigned IntDrop = 2;
  localparam int unsigned IntOverflow = 3;
  localparam int unsigned IntAxiError = 4;
  localparam int unsigned IntAfeError = 5;
  localparam int unsigned IntCascadeError = 6;
  localparam int unsigned IntArmRefused = 7;
  localparam int unsigned IntMissedTrigger = 8;
  localparam int unsigned IntCommitDone = 9;
  localparam int unsigned IntGroupInvalid = 10;
  localparam int unsigned NumIntBits = 11;

  // event entry word indices
  localparam int unsigned EvCtrl = 0;
  localparam int unsigned EvTiming = 1;
  localparam int unsigned EvTxX = 2;
  localparam int unsigned EvTxZ = 3;
  localparam int unsigned EvSteer = 4;
  localparam int unsigned EvOriginX = 5;
  localparam int unsigned EvOriginZ = 6;
  localparam int unsigned EvOriginStep = 7;
  localparam int unsigned EvDirection = 8;
  localparam int unsigned EvDirectionStep = 9;
  localparam int unsigned EvStartRange = 10;
  localparam int unsigned EvSurfaceRange = 11;
  localparam int unsigned EvTxRef = 12;
  localparam int unsigned EvAperture = 13;
  localparam int unsigned EvDirectivity = 14;
  localparam int unsigned EvAngle = 15;

  localparam int Q15One = 32767;
  localparam real Q15Scale = 32768.0;
  localparam real MmUnits = 1024.0;
  localparam real SpuUnits = 4096.0;
  localparam real LensSpuPerUnit = 0.02125 / 16.0;

  // converted geometry words are held in the signed 26-bit range
  localparam longint GeoHeldMax = (longint'(1) <<< 25) - 1;
  localparam longint GeoHeldMin = -(longint'(1) <<< 25);
  localparam int FiringTimeMax = 65535;

  typedef enum int {
    SourceArray,
    SourceRamp,
    SourcePrbs,
    SourceConstant,
    SourceLfsr
  } afe_source_e;

  typedef enum int {
    PartnerQuiet,
    PartnerEcho,
    PartnerNoise
  } partner_e;

  typedef logic [31:0] event_words_t[EventWords];
  typedef int channel_int_t[NumChannels];
  typedef logic [31:0] word_queue_t[$];

  // register and table addresses
  function automatic logic [ApbAddrW-1:0] element_addr(int unsigned element, int unsigned word);
    return TableElementBase + ApbAddrW'(16 * element + 4 * word);
  endfunction

  function automatic logic [ApbAddrW-1:0] window_addr(int unsigned window, int unsigned tap);
    return TableWindowBase + ApbAddrW'(256 * window + 4 * tap);
  endfunction

  function automatic logic [ApbAddrW-1:0] pattern_addr(int unsigned pattern, int unsigned state);
    return TablePatternBase + ApbAddrW'(256 * pattern + 4 * state);
  endfunction

  function automatic logic [ApbAddrW-1:0] event_addr(int unsigned entry, int unsigned word,
                                                      bit active = 1'b0);
    return (active ? TableEventActiveBase : TableEventBase) + ApbAddrW'(64 * entry + 4 * word);
  endfunction

  function automatic bit is_event_ctrl(logic [ApbAddrW-1:0] addr);
    return addr >= TableEventBase && addr < TableEventActiveBase &&
        (int'(addr) - int'(TableEventBase)) % (4 * EventWords) == 0;
  endfunction

  // event control word
  function automatic logic [31:0] event_ctrl_word(int unsigned mode, int unsigned lines, bit dec4,
                                                  bit ch128, int unsigned compound = 0,
                                                  int unsigned firings = 1,
                                                  int unsigned pattern = 0,
                                                  int unsigned window = 0,
                                                  int unsigned shift = 0,
                                                  bit cascade_ref = 1'b0,
                                                  bit ensemble = 1'b0);
    logic [31:0] word;
    word = '0;
    word[1:0] = 2'(mode);
    word[6:2] = 5'(lines);
    word[7] = dec4;
    word[8] = ch128;
    word[10:9] = 2'(compound);
    word[18:11] = 8'(firings);
    word[20:19] = 2'(pattern);
    word[22:21] = 2'(window);
    word[26:23] = 4'(shift);
    word[27] = cascade_ref;
    word[28] = ensemble;
    return word;
  endfunction

  function automatic bit capacity_accepts(logic [31:0] ctrl_word);
    int lines;
    int channel_groups;
    int dec;
    lines = int'(ctrl_word[6:2]);
    channel_groups = ctrl_word[8] ? 2 : 1;
    dec = ctrl_word[7] ? 4 : 2;
    return lines >= 1 && lines <= MaxLines && lines * channel_groups <= 8 * dec;
  endfunction

  function automatic int unsigned record_units(int unsigned count);
    return 1 + (count * RecordSampleBytes + RecordAlignBytes - 1) / RecordAlignBytes;
  endfunction

  // line roles and record lines of retrospective transmit beamforming
  localparam int unsigned NumSlots = 16;
  localparam int unsigned NumImageLines = 256;
  localparam int unsigned RecordFlagCompounded = 0;
  localparam int unsigned RecordFlagEnsemble = 1;

  function automatic bit ev_rtb(event_words_t words);
    return words[EvCtrl][29];
  endfunction

  function automatic int ev_line_base(event_words_t words);
    return ev_rtb(words) ? int'(words[EvAngle][23:16]) : 0;
  endfunction

  function automatic int ev_line_step(event_words_t words);
    return ev_rtb(words) ? int'(words[EvAngle][28:24]) : 0;
  endfunction

  function automatic bit group_has_earlier(event_words_t words);
    return words[EvCtrl][10:9] == 2'(CompoundAccumulate) ||
        words[EvCtrl][10:9] == 2'(CompoundLast);
  endfunction

  function automatic bit group_has_later(event_words_t words);
    return words[EvCtrl][10:9] == 2'(CompoundFirst) ||
        words[EvCtrl][10:9] == 2'(CompoundAccumulate);
  endfunction

  // an event with rtb clear gives all 16 lines its compound role
  function automatic bit line_has_earlier(event_words_t words, int line);
    if (!ev_rtb(words)) return group_has_earlier(words);
    return group_has_earlier(words) &&
        line + ev_line_step(words) <= int'(words[EvCtrl][6:2]) - 1;
  endfunction

  function automatic bit line_has_later(event_words_t words, int line);
    if (!ev_rtb(words)) return group_has_later(words);
    return group_has_later(words) && line >= ev_line_step(words);
  endfunction

  function automatic compound_e line_role(event_words_t words, int line);
    case ({line_has_earlier(words, line), line_has_later(words, line)})
      2'b01: return CompoundFirst;
      2'b11: return CompoundAccumulate;
      2'b10: return CompoundLast;
      default: return CompoundNone;
    endcase
  endfunction

  // lines 0 to R - 1 write records
  function automatic int record_lines(event_words_t words);
    int lines;
    lines = int'(words[EvCtrl][6:2]);
    if (!ev_rtb(words)) return group_has_later(words) ? 0 : lines;
    if (!group_has_later(words)) return lines;
    return ev_line_step(words) < lines ? ev_line_step(words) : lines;
  endfunction

  // lines of an event with rtb clear at and above its count still use their slots
  function automatic int lines_in_buffer(event_words_t words);
    return ev_rtb(words) ? int'(words[EvCtrl][6:2]) : int'(NumSlots);
  endfunction

  function automatic int line_slot(event_words_t words, int line);
    return (ev_line_base(words) + line) % int'(NumSlots);
  endfunction

  function automatic int header_line(event_words_t words, int line);
    return ev_rtb(words) ? (ev_line_base(words) + line) % int'(NumImageLines) : line;
  endfunction

  function automatic int record_flags(event_words_t words, int line);
    int flags;
    flags = 0;
    if (line_has_earlier(words, line)) flags |= 1 << RecordFlagCompounded;
    if (words[EvCtrl][28]) flags |= 1 << RecordFlagEnsemble;
    return flags;
  endfunction

  // slot valid bits at the first slot of a firing: lines of role last that find their bit
  // clear are dropped, the others of lines 0 to R - 1 are allocated
  function automatic void first_slot_lines(event_words_t words,
                                           ref logic [NumSlots-1:0] valid,
                                           output logic [MaxLines-1:0] allocated,
                                           output int dropped, output bit last_kept);
    int records;
    records = record_lines(words);
    allocated = '0;
    dropped = 0;
    last_kept = 1'b0;
    if (words[EvCtrl][10:9] == 2'(CompoundFirst)) valid = '0;
    for (int l = 0; l < records; l++) begin
      if (line_role(words, l) != CompoundLast) allocated[l] = 1'b1;
      else if (valid[line_slot(words, l)]) begin
        allocated[l] = 1'b1;
        last_kept = 1'b1;
      end else begin
        dropped++;
      end
    end
    for (int l = 0; l < lines_in_buffer(words); l++)
      if (line_role(words, l) == CompoundLast) valid[line_slot(words, l)] = 1'b0;
  endfunction

  // an abort clears every bit, a clean drain sets the bits of the slots written as first
  function automatic void drain_lines(event_words_t words, bit aborted,
                                      ref logic [NumSlots-1:0] valid);
    if (aborted) begin
      valid = '0;
      return;
    end
    for (int l = 0; l < lines_in_buffer(words); l++)
      if (line_role(words, l) == CompoundFirst) valid[line_slot(words, l)] = 1'b1;
  endfunction

  // arithmetic of the specification
  function automatic longint rnd(longint x, int n);
    return (x + (longint'(1) <<< (n - 1))) >>> n;
  endfunction

  function automatic longint round_half_up(real x);
    return longint'($floor(x + 0.5));
  endfunction

  function automatic real geo_spu(int value, int unsigned sound_scale);
    longint converted;
    converted = rnd(longint'(value) * longint'(sound_scale), 18);
    if (converted > GeoHeldMax) converted = GeoHeldMax;
    if (converted < GeoHeldMin) converted = GeoHeldMin;
    return real'(converted) / SpuUnits;
  endfunction

  function automatic int mm_units(real mm);
    return int'(round_half_up(mm * MmUnits));
  endfunction

  function automatic int q15(real value);
    longint scaled;
    scaled = round_half_up(value * Q15Scale);
    if (scaled > longint'(Q15One)) scaled = longint'(Q15One);
    if (scaled < -longint'(Q15One) - 1) scaled = -longint'(Q15One) - 1;
    return int'(scaled);
  endfunction

  function automatic real hypot(real x, real z);
    return $sqrt(x * x + z * z);
  endfunction

  function automatic real signed_q15(logic [15:0] value);
    return real'($signed(value)) / Q15Scale;
  endfunction

  function automatic real signed_word(logic [31:0] value);
    return real'($signed(value));
  endfunction

  // text files of 32-bit hex words, one per line, with // comments
  function automatic int read_hex_words(string path, ref logic [31:0] words[$]);
    int fd;
    string line;
    string field;
    int cut;
    logic [31:0] value;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    words.delete();
    while ($fgets(line, fd) > 0) begin
      cut = line.len();
      for (int i = 0; i + 1 < line.len(); i++) begin
        if (line[i] == "/" && line[i+1] == "/") begin
          cut = i;
          break;
        end
      end
      field = line.substr(0, cut - 1);
      if ($sscanf(field, "%h", value) == 1) words.push_back(value);
    end
    $fclose(fd);
    return words.size();
  endfunction

  // every testbench error goes through here, so one count decides the verdict
  int unsigned error_count = 0;

  function automatic void dv_error(string message);
    error_count++;
    if (error_count <= 50) $display("ERROR at %0t ps: %s", $realtime, message);
    if (error_count == 50) $display("further errors are counted but not printed");
  endfunction

  // sparse memory behind the AXI model, keyed by model id and byte address
  byte unsigned memory_bytes[longint unsigned];

  function automatic longint unsigned memory_key(int unsigned id, longint unsigned addr);
    return (longint'(id) << AxiAddrW) | (addr & ((longint'(1) << AxiAddrW) - 1));
  endfunction

  function automatic void memory_write_byte(int unsigned id, longint unsigned addr, byte unsigned value);
    memory_bytes[memory_key(id, addr)] = value;
  endfunction

  function automatic logic [31:0] memory_read_word(int unsigned id, longint unsigned addr);
    logic [31:0] word;
    longint unsigned key;
    for (int b = 0; b < 4; b++) begin
      key = memory_key(id, addr + longint'(b));
      word[8*b+:8] = memory_bytes.exists(key) ? memory_bytes[key] : 8'h00;
    end
    return word;
  endfunction

  function automatic bit memory_written(int unsigned id, longint unsigned addr);
    return memory_bytes.exists(memory_key(id, addr));
  endfunction

  function automatic void memory_clear();
    memory_bytes.delete();
  endfunction

  function automatic void memory_clear_id(int unsigned id);
    longint unsigned key;
    longint unsigned keys[$];
    foreach (memory_bytes[key]) if ((key >> AxiAddrW) == longint'(id)) keys.push_back(key);
    foreach (keys[k]) memory_bytes.delete(keys[k]);
  endfunction

endpackage
