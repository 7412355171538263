// Bound into a unit by the generated bind file of make gls. Writes the unit's ports, sampled
// before every rising clock edge, to vectors.<instance path>.txt as lines of
// "<edges> <hex>", where a line stands for that many edges with the same value. With
// SecondClock the edges of both clocks are written in time order, and each word carries
// the clocks that rise at that time in its two top bits (bit 0 above the sample is clk_i).
module rkb_gls_probe #(
    parameter int unsigned Width = 1,
    parameter bit SecondClock = 1'b0
) (
    input logic             clk_i,
    input logic             clk2_i,
    input logic [Width-1:0] sample_i
);

  localparam int unsigned RecordW = SecondClock ? Width + 2 : Width;

  int fd = 0;
  int unsigned repeats = 0;
  logic [RecordW-1:0] held;

  // +gls_dir=<folder>, +gls_instances=<name>,<name>,... (substrings of the instance path)
  function automatic bit selected(string path, string list);
    int start;
    string name;
    if (list == "") return 1'b1;
    start = 0;
    for (int k = 0; k <= list.len(); k++) begin
      if (k == list.len() || list[k] == ",") begin
        name = list.substr(start, k - 1);
        for (int p = 0; name.len() > 0 && p + name.len() <= path.len(); p++)
        if (path.substr(p, p + name.len() - 1) == name) return 1'b1;
        start = k + 1;
      end
    end
    return 1'b0;
  endfunction

  // declared here, because locals would add an unnamed block to the %m path
  string folder;
  string list;
  string path;

  initial begin
    folder = ".";
    list   = "";
    void'($value$plusargs("gls_dir=%s", folder));
    void'($value$plusargs("gls_instances=%s", list));
    path = $sformatf("%m");
    if (selected(path, list)) begin
      fd = $fopen({folder, "/vectors.", path, ".txt"}, "w");
      if (fd == 0) $fatal(1, "gls probe: cannot open a vector file in %s", folder);
    end
  end

  function automatic void put(logic [RecordW-1:0] record);
    if (repeats != 0 && record == held) begin
      repeats++;
    end else begin
      if (repeats != 0) $fwrite(fd, "%0d %h\n", repeats, held);
      held = record;
      repeats = 1;
    end
  endfunction

  // an edge waits until the next edge at another time, so that edges of both clocks at
  // one time become one word whichever process runs first
  logic                pending = 1'b0;
  realtime             pending_time;
  logic    [      1:0] pending_rise;
  logic    [Width-1:0] pending_sample;

  function automatic void note(logic [1:0] rise, logic [Width-1:0] sample);
    if (pending && pending_time == $realtime) begin
      pending_rise |= rise;
      return;
    end
    if (pending) put(RecordW'({pending_rise, pending_sample}));
    pending = 1'b1;
    pending_time = $realtime;
    pending_rise = rise;
    pending_sample = sample;
  endfunction

  // sampled values, so that a testbench driving with blocking assignments is seen before the edge
  always @(posedge clk_i) begin
    if (fd != 0) note(2'b01, $sampled(sample_i));
  end

  if (SecondClock) begin : g_second_clock
    always @(posedge clk2_i) begin
      if (fd != 0) note(2'b10, $sampled(sample_i));
    end
  end

  final begin
    if (fd != 0) begin
      if (pending) put(RecordW'({pending_rise, pending_sample}));
      if (repeats != 0) $fwrite(fd, "%0d %h\n", repeats, held);
      $fclose(fd);
    end
  end

endmodule
