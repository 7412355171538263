package rkb_dv_tap_probe_pkg;

  int dump_fd = 0;
  bit dump_data = 1'b0;
  bit dump_lanes = 1'b0;
  bit dump_checked = 1'b0;
  int instances = 0;

  // +tap_dump=<file> turns the probes on, +tap_dump_data=1 adds the buffer taps and
  // +tap_dump_lanes=1 the input ports of every lane
  function automatic int open_dump();
    string path;
    int flag;
    if (!dump_checked) begin
      dump_checked = 1'b1;
      if ($value$plusargs("tap_dump=%s", path)) begin
        dump_fd = $fopen(path, "w");
        if (dump_fd == 0) $fatal(1, "tap probe: cannot open %s", path);
      end
      if ($value$plusargs("tap_dump_data=%d", flag)) dump_data = flag != 0;
      if ($value$plusargs("tap_dump_lanes=%d", flag)) dump_lanes = flag != 0;
    end
    return dump_fd;
  endfunction

  // instance numbers keep the dump lines short, the name is written once
  function automatic int register(string kind, string name);
    int id;
    id = instances++;
    if (open_dump() != 0) $fdisplay(dump_fd, "I %0d %s %s", id, kind, name);
    return id;
  endfunction

endpackage
