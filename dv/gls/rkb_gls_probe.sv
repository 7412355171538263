// Bound into a unit by the generated bind file of make gls. Writes the unit's ports, sampled
// before every rising clock edge, to vectors.<instance path>.txt as lines of
// "<edges> <hex>", where a line stands for that many edges with the same value. With
// SecondClock the edges of both clocks are written in time order, and each word carries
// the clocks that rise at that time in its two top bits (bit 0 above the sample is clk_i).
// With ParentWidth, element n of parent_i is written below the sample, where n is the
// last index in the instance path (lane k of gen_lane[k].u_lane).
module rkb_gls_probe #(
    parameter int unsigned Width = 1,
    parameter bit SecondClock = 1'b0,
    parameter int unsigned ParentWidth = 0,
    parameter int unsigned ParentElements = 1
) (
    input logic                                       clk_i,
    input logic                                       clk2_i,
    input logic [                          Width-1:0] sample_i,
    input logic [(ParentWidth > 0 ? ParentWidth : 1)-1:0] parent_i
);

  localparam int unsigned ElementW = ParentWidth / ParentElements;
  localparam int unsigned ParentKeptW = ParentWidth > 0 ? ParentWidth : 1;
  localparam int unsigned ElementKeptW = ElementW > 0 ? ElementW : 1;
  localparam int unsigned SampleW = Width + ElementW;
  localparam int unsigned RecordW = SecondClock ? SampleW + 2 : SampleW;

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

  // last index in the path
  function automatic int path_index(string path);
    int close;
    int open;
    int index;
    close = -1;
    for (int c = path.len() - 1; c >= 0 && close < 0; c--) if (path[c] == "]") close = c;
    if (close < 0) $fatal(1, "gls probe: no index in %s for the parent element", path);
    open = close - 1;
    while (open > 0 && path[open] != "[") open--;
    if (path[open] != "[" || close - open < 2) $fatal(1, "gls probe: no index in %s", path);
    index = 0;
    for (int c = open + 1; c < close; c++) begin
      if (path[c] < "0" || path[c] > "9") $fatal(1, "gls probe: index of %s is not a number", path);
      index = index * 10 + int'(path[c]) - 48;
    end
    if (index >= ParentElements) $fatal(1, "gls probe: index %0d of %s beyond %0d elements", index, path, ParentElements);
    return index;
  endfunction

  // declared here, because locals would add an unnamed block to the %m path
  string folder;
  string list;
  string path;
  int    element = 0;

  initial begin
    folder = ".";
    list   = "";
    void'($value$plusargs("gls_dir=%s", folder));
    void'($value$plusargs("gls_instances=%s", list));
    path = $sformatf("%m");
    if (selected(path, list)) begin
      if (ParentWidth > 0) element = path_index(path);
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
  logic                  pending = 1'b0;
  realtime               pending_time;
  logic    [        1:0] pending_rise;
  logic    [SampleW-1:0] pending_sample;

  function automatic void note(logic [1:0] rise, logic [SampleW-1:0] sample);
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

  function automatic logic [ElementKeptW-1:0] element_of(logic [ParentKeptW-1:0] word);
    return word[element*ElementKeptW+:ElementKeptW];
  endfunction

  // sampled values, so that a testbench driving with blocking assignments is seen before the edge
  if (ParentWidth > 0) begin : g_parent
    always @(posedge clk_i) begin
      if (fd != 0) note(2'b01, {$sampled(sample_i), element_of($sampled(parent_i))});
    end

    if (SecondClock) begin : g_second_clock
      always @(posedge clk2_i) begin
        if (fd != 0) note(2'b10, {$sampled(sample_i), element_of($sampled(parent_i))});
      end
    end
  end else begin : g_ports
    always @(posedge clk_i) begin
      if (fd != 0) note(2'b01, $sampled(sample_i));
    end

    if (SecondClock) begin : g_second_clock
      always @(posedge clk2_i) begin
        if (fd != 0) note(2'b10, $sampled(sample_i));
      end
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
