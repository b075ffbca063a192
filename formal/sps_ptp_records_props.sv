// =============================================================================
// sps_ptp_records_props.sv : formal harness of the record queues
// =============================================================================

module sps_ptp_records_props
  import sps_ptp_pkg::*;
#(
    parameter  int unsigned SOURCES      = 3,
    parameter  int unsigned SOURCE_DEPTH = 2,
    parameter  int unsigned QUEUE_DEPTH  = 4,
    localparam int unsigned COUNT_W      = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned SOURCE_W     = $clog2(SOURCES)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [SOURCES-1:0]  in_valid_i,
    input logic                pop_i,
    input logic                mark_i,
    input logic [SOURCE_W-1:0] mark_source_i
);

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  // The queues neither look at nor change record data, so two marked records
  // of one source, the first tagged 1 and the second 2, with every other
  // record tagged 0, stand for any two records of that source.
  localparam int unsigned LEAVE_CYCLES = SOURCE_DEPTH * SOURCES + QUEUE_DEPTH + 4;
  localparam int unsigned WAIT_W       = $clog2(LEAVE_CYCLES + 2);

  ptp_record_t [SOURCES-1:0] in_record;
  logic                      head_valid;
  ptp_record_t               head;
  logic [COUNT_W-1:0]        count;
  logic [SOURCES-1:0]        drop;
  logic [SOURCE_W-1:0]       source_q;
  logic [1:0]                marked_q;
  logic [1:0]                tag;

  assign tag = (mark_i && marked_q != 2'd2) ? marked_q + 2'd1 : 2'd0;

  always_comb begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      in_record[source]        = '0;
      in_record[source].index  = PORT_W'(source);
      in_record[source].seq_id = (source_q == SOURCE_W'(source)) ? 16'(tag) : 16'd0;
    end
  end

  sps_ptp_records #(
      .SOURCES     (SOURCES),
      .SOURCE_DEPTH(SOURCE_DEPTH),
      .QUEUE_DEPTH (QUEUE_DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (in_valid_i),
      .in_record_i (in_record),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop_i),
      .count_o     (count),
      .drop_o      (drop)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // The marked source is chosen freely in reset
  always_ff @(posedge clk_i) begin
    if (first_q) begin
      source_q <= mark_source_i;
    end
  end

  always_comb begin
    assume (32'(mark_source_i) < SOURCES);
    assume (first_q || 32'(source_q) < SOURCES);
  end

  // ===========================================================================
  // Marked records
  // ===========================================================================

  logic             pop;
  logic [1:0]       pop_tag;
  logic             pop_marked_source;
  logic [1:0]       popped_q;
  logic [WAIT_W-1:0] waited_q;
  logic [1:0]       hidden_q;

  assign pop               = pop_i && head_valid;
  assign pop_tag           = head.seq_id[1:0];
  assign pop_marked_source = (head.index == PORT_W'(source_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
      popped_q <= '0;
      waited_q <= '0;
      hidden_q <= '0;
    end else begin
      if (tag != 2'd0 && in_valid_i[source_q] && !drop[source_q]) begin
        marked_q <= marked_q + 2'd1;
      end
      if (pop && pop_tag == 2'd1) begin
        popped_q[0] <= 1'b1;
      end
      if (pop && pop_tag == 2'd2) begin
        popped_q[1] <= 1'b1;
      end

      // Cycles the first marked record waits while software reads
      if (marked_q != 2'd0 && !popped_q[0] && pop_i && !(pop && pop_tag == 2'd1)) begin
        waited_q <= (waited_q == '1) ? waited_q : waited_q + 1'b1;
      end else begin
        waited_q <= '0;
      end

      if (count != '0 && !head_valid) begin
        hidden_q <= (hidden_q == '1) ? hidden_q : hidden_q + 1'b1;
      end else begin
        hidden_q <= '0;
      end
    end
  end

  // verilog_format: off
  // ===========================================================================
  // Properties
  // ===========================================================================

  // Nothing changed or invented: only the marked source carries a tag, and
  // only after the marked record entered
  a_records_tag_source : assert property (@(posedge clk_i)
    !rst_ni || !pop || (pop_tag == 2'd0) || pop_marked_source);
  a_records_tag_entered : assert property (@(posedge clk_i)
    !rst_ni || !pop || (32'(pop_tag) <= 32'(marked_q)));

  // Order and nothing duplicated: the first marked record leaves once, and
  // the second once and after it
  a_records_first_once : assert property (@(posedge clk_i)
    !rst_ni || !pop || (pop_tag != 2'd1) || !popped_q[0]);
  a_records_second_once : assert property (@(posedge clk_i)
    !rst_ni || !pop || (pop_tag != 2'd2) || (popped_q == 2'b01));

  // Nothing lost: the first marked record leaves while software keeps reading
  a_records_leaves : assert property (@(posedge clk_i)
    !rst_ni || (32'(waited_q) <= LEAVE_CYCLES));

  // A moved record reaches the head within two cycles
  a_records_shown : assert property (@(posedge clk_i)
    !rst_ni || (hidden_q <= 2'd2));

  // Occupancy, and drops only of presented records
  a_records_count : assert property (@(posedge clk_i)
    !rst_ni || (32'(count) <= QUEUE_DEPTH));
  a_records_drop : assert property (@(posedge clk_i)
    !rst_ni || ((drop & ~in_valid_i) == '0));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  c_records_second : cover property (@(posedge clk_i)
    rst_ni && pop && (pop_tag == 2'd2));
  c_records_full : cover property (@(posedge clk_i)
    rst_ni && pop && (32'(count) == QUEUE_DEPTH));
  c_records_all_sources : cover property (@(posedge clk_i)
    rst_ni && (in_valid_i == '1) && (drop == '0));
  c_records_drop : cover property (@(posedge clk_i)
    rst_ni && (drop != '0));

  // verilog_format: on

endmodule
