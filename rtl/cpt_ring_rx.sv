// Ring receive buffer
//
// Builds commands from upstream flits into a two-place buffer and hands them
// to the ring node from the head. A command still arriving is built in the
// free place, and upstream is refused only while both places hold complete
// commands. The head's header has a register of its own, so that the node's
// decisions on it start from flops. A start flit in the middle of a command
// drops the partial one, and page flits with no header are taken and dropped,
// so a neighbour's reset cannot shift the framing.

module cpt_ring_rx
  import cpt_pkg::*;
#(
    parameter int unsigned MASK_W = 2 ** NODE_W
) (
    input logic clk,
    input logic rst_n,

    input  logic              ring_in_valid,
    output logic              ring_in_ready,
    input  logic [FLIT_W-1:0] ring_in_flit,
    input  logic              ring_in_start,

    output logic              rx_head_valid,
    output logic [FLIT_W-1:0] rx_head_header,
    output logic [  PN_W-1:0] rx_head_first_page,
    output logic [  PN_W-1:0] rx_head_last_page,
    output logic [MASK_W-1:0] rx_head_starve,
    input  logic              rx_head_pop,
    output logic [       1:0] rx_held,

    output logic rx_error_partial,
    output logic rx_error_opcode
);

  localparam int unsigned PLACES = 2;
  localparam int unsigned OP_LSB = 61;

  // The first-page flit carries the starvation mask above the page. Header
  // bits 6:0 are reserved and not kept.
  localparam int unsigned FIRST_W = PN_W + MASK_W;
  localparam int unsigned HEADER_LSB = 7;

  typedef enum logic [1:0] {
    PART_NONE,
    PART_HEADER,
    PART_FIRST
  } part_e;

  logic                                     running_q;
  logic                                     head_q;
  logic  [                1:0]              count_q;
  part_e                                    part_q;
  logic                                     take;
  logic                                     build_place;
  logic  [                2:0]              flit_op;
  logic                                     take_header;
  logic                                     take_first;
  logic                                     take_last;
  logic                                     complete;

  logic  [FLIT_W-1:HEADER_LSB]              head_header_q;
  logic  [FLIT_W-1:HEADER_LSB]              spare_header_q;
  logic                                     header_to_head;
  logic                                     header_to_spare;
  logic                                     head_header_load;
  logic                                     head_header_clk;
  logic                                     spare_header_clk;
  logic  [         PLACES-1:0][FIRST_W-1:0] first_flit_q;
  logic  [         PLACES-1:0][   PN_W-1:0] last_page_q;
  logic  [         PLACES-1:0]              first_write;
  logic  [         PLACES-1:0]              last_write;
  logic  [         PLACES-1:0]              first_clk;
  logic  [         PLACES-1:0]              last_clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign ring_in_ready = running_q && (count_q != 2'd2);
  assign take = ring_in_valid && ring_in_ready;
  assign build_place = head_q ^ count_q[0];
  assign flit_op = ring_in_flit[OP_LSB+:3];

  // Framing
  assign take_header = take && ring_in_start;
  assign take_first = take && !ring_in_start && (part_q == PART_HEADER);
  assign take_last = take && !ring_in_start && (part_q == PART_FIRST);
  assign complete = (take_header && (flit_op == 3'd0)) || take_last;

  assign rx_error_partial = take_header && (part_q != PART_NONE);
  assign rx_error_opcode = take_header && (flit_op inside {3'd6, 3'd7});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= 1'b0;
      count_q <= '0;
      part_q  <= PART_NONE;
    end else begin
      if (rx_head_pop) begin
        head_q <= !head_q;
      end

      count_q <= count_q + {1'b0, complete} - {1'b0, rx_head_pop};

      if (take_header) begin
        part_q <= (flit_op == 3'd0) ? PART_NONE : PART_HEADER;
      end else if (take_first) begin
        part_q <= PART_FIRST;
      end else if (take_last) begin
        part_q <= PART_NONE;
      end
    end
  end

  // Headers. A header is built at the head while the buffer is empty or
  // its head leaves in the same cycle, and otherwise in the spare register,
  // which moves to the head when the head leaves. The head's data select
  // leaves out the pop, which arrives late, because a header taken without a
  // pop goes to the head only into an empty buffer.
  assign header_to_head   = take_header && ((count_q == 2'd0) || rx_head_pop);
  assign header_to_spare  = take_header && (count_q != 2'd0) && !rx_head_pop;
  assign head_header_load = header_to_head || rx_head_pop;

  cpt_clock_gate u_head_header_gate (
      .clk      (clk),
      .enable   (head_header_load),
      .gated_clk(head_header_clk)
  );

  cpt_clock_gate u_spare_header_gate (
      .clk      (clk),
      .enable   (header_to_spare),
      .gated_clk(spare_header_clk)
  );

  always_ff @(posedge head_header_clk) begin
    head_header_q <= take_header ? ring_in_flit[FLIT_W-1:HEADER_LSB] : spare_header_q;
  end

  always_ff @(posedge spare_header_clk) begin
    spare_header_q <= ring_in_flit[FLIT_W-1:HEADER_LSB];
  end

  // First and last flits, by place
  for (genvar p = 0; p < PLACES; p++) begin : g_place
    assign first_write[p] = take_first && (build_place == 1'(p));
    assign last_write[p]  = take_last && (build_place == 1'(p));

    cpt_clock_gate u_first_gate (
        .clk      (clk),
        .enable   (first_write[p]),
        .gated_clk(first_clk[p])
    );

    cpt_clock_gate u_last_gate (
        .clk      (clk),
        .enable   (last_write[p]),
        .gated_clk(last_clk[p])
    );

    logic [FIRST_W-1:0] place_first_q;
    logic [PN_W-1:0] place_last_q;

    always_ff @(posedge first_clk[p]) begin
      place_first_q <= ring_in_flit[FIRST_W-1:0];
    end

    always_ff @(posedge last_clk[p]) begin
      place_last_q <= ring_in_flit[PN_W-1:0];
    end

    assign first_flit_q[p] = place_first_q;
    assign last_page_q[p]  = place_last_q;
  end

  // Head
  assign rx_head_valid = count_q != '0;
  assign rx_head_header = {head_header_q, HEADER_LSB'(0)};
  assign rx_head_first_page = first_flit_q[head_q][PN_W-1:0];
  assign rx_head_starve = first_flit_q[head_q][PN_W+:MASK_W];
  assign rx_head_last_page = last_page_q[head_q];
  assign rx_held = count_q + {1'b0, part_q != PART_NONE};

endmodule
