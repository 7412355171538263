`include "rkb_assert.svh"

module rkb_sum_deskew
  import rkb_pkg::*;
#(
    parameter int unsigned ContextW = 3
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     primary_i,
    input  casc_sum_t                own_i,
    input  logic      [ContextW-1:0] own_context_i,
    input  casc_sum_t                partner_i,
    output logic                     valid_o,
    output logic      [   LineW-1:0] line_o,
    output logic      [ContextW-1:0] context_o,
    output raw_sum_t                 sum_o,
    output logic                     error_o,
    output logic      [  EventW-1:0] error_event_o,
    output logic      [ FiringW-1:0] error_firing_o
);

  // The own sum is due DeskewCycles after it was driven on casc_sum_o, so a
  // partner sum driven on the port up to CascadeSumWindow cycles later has just
  // reached its receive register, and one driven CascadeSumWindow cycles
  // earlier has waited twice that long.
  localparam int unsigned MaxAge = 2 * CascadeSumWindow;
  localparam int unsigned PartnerDepth = MaxAge + 2;
  localparam int unsigned PointerW = $clog2(PartnerDepth);
  localparam int unsigned FillW = $clog2(PartnerDepth + 1);
  localparam int unsigned AgeW = $clog2(MaxAge + 1) + 1;

  // tag and sum of a line, without the valid bit
  typedef struct packed {
    logic [LineW-1:0] line;
    logic [DepthW-1:0] depth;
    logic [EventW-1:0] event_index;
    logic [FiringW-1:0] firing;
    logic [FrameTagW-1:0] frame_tag;
  } sum_tag_t;

  typedef struct packed {
    sum_tag_t tag;
    raw_sum_t sum;
  } line_sum_t;

  line_sum_t own_entry;
  line_sum_t partner_entry;

  assign own_entry = '{
          tag: '{own_i.line, own_i.depth, own_i.event_index, own_i.firing, own_i.frame_tag},
          sum: own_i.sum
      };
  assign partner_entry = '{
          tag: '{
              partner_i.line,
              partner_i.depth,
              partner_i.event_index,
              partner_i.firing,
              partner_i.frame_tag
          },
          sum: partner_i.sum
      };

  // own line sums
  logic                     own_valid_q  [DeskewCycles];
  line_sum_t                own_q        [DeskewCycles];
  logic      [ContextW-1:0] own_context_q[DeskewCycles];
  logic                     due_valid;
  line_sum_t                due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < DeskewCycles; n++) own_valid_q[n] <= 1'b0;
    end else begin
      own_valid_q[0] <= own_i.valid;
      for (int n = 1; n < DeskewCycles; n++) own_valid_q[n] <= own_valid_q[n-1];
    end
  end

  always_ff @(posedge clk_i) begin
    own_q[0]         <= own_entry;
    own_context_q[0] <= own_context_i;
    for (int n = 1; n < DeskewCycles; n++) begin
      own_q[n]         <= own_q[n-1];
      own_context_q[n] <= own_context_q[n-1];
    end
  end

  assign due_valid = own_valid_q[DeskewCycles-1];
  assign due       = own_q[DeskewCycles-1];

  // partner receive queue, stamped with the cycle the entry becomes visible
  line_sum_t                partner_q    [PartnerDepth];
  logic      [    AgeW-1:0] arrival_q    [PartnerDepth];
  logic      [PointerW-1:0] write_ptr_q;
  logic      [PointerW-1:0] read_ptr_q;
  logic      [   FillW-1:0] fill_q;
  logic      [    AgeW-1:0] now_q;

  line_sum_t                head;
  logic                     head_valid;
  logic      [    AgeW-1:0] head_age;
  logic                     head_matches;
  logic                     deadline;
  logic                     accept;
  logic                     stale;
  logic                     push;
  logic                     pop;

  assign head         = partner_q[read_ptr_q];
  assign head_valid   = (fill_q != '0);
  assign head_age     = now_q - arrival_q[read_ptr_q];
  assign head_matches = head_valid && (head_age <= AgeW'(MaxAge)) && (head.tag == due.tag);

  assign deadline     = primary_i && due_valid;
  assign accept       = deadline && head_matches;
  assign stale        = head_valid && (head_age > AgeW'(MaxAge));
  assign pop          = accept || stale;
  assign push         = primary_i && partner_i.valid;

  function automatic logic [PointerW-1:0] next_pointer(logic [PointerW-1:0] pointer);
    return (pointer == PointerW'(PartnerDepth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
      now_q       <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (!primary_i) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        fill_q      <= '0;
      end else begin
        if (push) write_ptr_q <= next_pointer(write_ptr_q);
        if (pop) read_ptr_q <= next_pointer(read_ptr_q);
        fill_q <= fill_q + FillW'(push) - FillW'(pop);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      partner_q[write_ptr_q] <= partner_entry;
      arrival_q[write_ptr_q] <= now_q + 1'b1;
    end
  end

  // partner add and error pulse
  raw_sum_t due_sum;
  raw_sum_t head_sum;

  assign due_sum  = due.sum;
  assign head_sum = head.sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      error_o <= 1'b0;
    end else begin
      valid_o <= due_valid;
      error_o <= (deadline && !accept) || stale;
    end
  end

  // An error names the firing of its sum, so that a stale sum of an aborted
  // firing does not abort the next one. Without an error the words are zero,
  // because the head of an empty queue was never written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_event_o  <= '0;
      error_firing_o <= '0;
    end else if (deadline && !accept) begin
      error_event_o  <= due.tag.event_index;
      error_firing_o <= due.tag.firing;
    end else if (stale) begin
      error_event_o  <= head.tag.event_index;
      error_firing_o <= head.tag.firing;
    end else begin
      error_event_o  <= '0;
      error_firing_o <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    line_o    <= due.tag.line;
    context_o <= own_context_q[DeskewCycles-1];
    sum_o.i   <= due_sum.i + (accept ? head_sum.i : '0);
    sum_o.q   <= due_sum.q + (accept ? head_sum.q : '0);
  end

  `RKB_ASSERT(FillInRange, fill_q <= FillW'(PartnerDepth))
  `RKB_ASSERT(QueueHasRoom, push |-> fill_q < FillW'(PartnerDepth) || pop)
  `RKB_ASSERT_KNOWN(ErrorKnown, error_o)
  `RKB_ASSERT_KNOWN(ErrorEventKnown, error_event_o)
  `RKB_ASSERT_KNOWN(ErrorFiringKnown, error_firing_o)

endmodule
