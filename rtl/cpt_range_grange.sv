// G range of a range walk
//
// Holds the last G range that a range search found, with the bound and
// offset adds of a VS+G fill. Under VS+G the walker moves the G range into
// GVA space (bounds minus the VS offset), sums the fill offset o1 + o2 into
// the G offset register and clips the VS descriptor to the G range. Each
// wide add takes two cycles, low half first, with the carry registered.

module cpt_range_grange
  import cpt_pkg::*;
(
    input logic clk,

    input logic                  range_load,
    input logic                  attr_load,
    input logic                  bounds_step,
    input logic                  bounds_high_step,
    input logic                  offset_high_step,
    input logic [      PN_W-1:0] base_page,
    input logic [      PN_W-1:0] limit_page,
    // Offset and permissions of the attribute beat
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_DATA_W-1:0] beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [     PPN_W-1:0] vs_offset,
    input logic [      PN_W-1:0] vs_node_page,
    input logic [     VPN_W-1:0] vs_span_base,
    input logic [     VPN_W-1:0] vs_span_limit,

    output logic      [PPN_W-1:0] grange_offset,
    output pte_perm_t             grange_perm,
    output logic                  vs_node_in_range,
    output logic      [VPN_W-1:0] clip_base,
    output logic      [VPN_W-1:0] clip_limit
);

  // The GVA to GPA shift of a VS+G search lies between -2^36 and 2^38
  localparam int unsigned SHIFT_W = PN_W + 2;
  localparam int unsigned ADD_LOW_W = PPN_W / 2;
  localparam int unsigned ADD_HIGH_W = PPN_W - ADD_LOW_W;
  localparam int unsigned BOUND_LOW_W = SHIFT_W / 2;
  localparam int unsigned BOUND_HIGH_W = SHIFT_W - BOUND_LOW_W;
  localparam int unsigned GRANGE_HIGH_W = PN_W - BOUND_LOW_W;

  typedef struct packed {
    logic [PPN_W-1:0] offset;
    pte_perm_t        perm;
  } attr_t;

  logic [PN_W-1:0] grange_base_q;
  logic [PN_W-1:0] grange_limit_q;
  logic [PN_W-1:0] grange_base_d;
  logic [PN_W-1:0] grange_limit_d;
  logic [BOUND_LOW_W-1:0] grange_base_low_q;
  logic [GRANGE_HIGH_W-1:0] grange_base_high_q;
  logic [BOUND_LOW_W-1:0] grange_limit_low_q;
  logic [GRANGE_HIGH_W-1:0] grange_limit_high_q;
  attr_t grange_attr_d;
  logic [ADD_LOW_W-1:0] grange_offset_low_q;
  logic [ADD_HIGH_W-1:0] grange_offset_high_q;
  pte_perm_t grange_perm_q;
  logic grange_base_low_load;
  logic grange_base_high_load;
  logic grange_limit_low_load;
  logic grange_limit_high_load;
  logic grange_attr_load;
  logic grange_offset_low_load;
  logic grange_offset_high_load;
  logic grange_base_low_clk;
  logic grange_base_high_clk;
  logic grange_limit_low_clk;
  logic grange_limit_high_clk;
  logic grange_attr_clk;
  logic grange_offset_low_clk;
  logic grange_offset_high_clk;

  logic [BOUND_LOW_W:0] base_low;
  logic [BOUND_HIGH_W-1:0] base_high;
  logic [BOUND_LOW_W:0] limit_low;
  logic [BOUND_HIGH_W-1:0] limit_high;
  logic [ADD_LOW_W:0] offset_low;
  logic [ADD_HIGH_W-1:0] offset_high;
  logic carry_base_q;
  logic carry_limit_q;
  logic carry_offset_q;

  // Bounds of the G range in GVA space, low halves in BOUNDS_LOW and high
  // halves in BOUNDS_HIGH. The page is below 2^36 and its GPA below 2^38, so
  // the shift (GPA - page) is the low 40 bits of the VS offset taken as signed.
  // The lower bound is at most the page and the upper bound at least the
  // page, so a sign and a 36-bit overflow flag are all we keep beyond the low
  // bits.
  assign base_low = {1'b0, grange_base_q[BOUND_LOW_W-1:0]} +
      {1'b0, ~vs_offset[BOUND_LOW_W-1:0]} + (BOUND_LOW_W + 1)'(1);
  assign base_high = BOUND_HIGH_W'(grange_base_q[PN_W-1:BOUND_LOW_W]) +
      ~vs_offset[SHIFT_W-1:BOUND_LOW_W] + BOUND_HIGH_W'(carry_base_q);
  assign limit_low = {1'b0, grange_limit_q[BOUND_LOW_W-1:0]} +
      {1'b0, ~vs_offset[BOUND_LOW_W-1:0]} + (BOUND_LOW_W + 1)'(1);
  assign limit_high = BOUND_HIGH_W'(grange_limit_q[PN_W-1:BOUND_LOW_W]) +
      ~vs_offset[SHIFT_W-1:BOUND_LOW_W] + BOUND_HIGH_W'(carry_limit_q);

  // The add steps pick the data and the descriptor hit only enables, so the
  // beat compare stays off the data select
  always_comb begin
    grange_base_low_load = range_load || bounds_step;
    grange_base_high_load = range_load || bounds_high_step;
    grange_base_d = base_page;
    if (bounds_step) begin
      grange_base_d[BOUND_LOW_W-1:0] = base_low[BOUND_LOW_W-1:0];
    end
    if (bounds_high_step) begin
      grange_base_d[PN_W-1:BOUND_LOW_W] = {
        1'b0, base_high[BOUND_HIGH_W-1], base_high[VPN_W-BOUND_LOW_W-1:0]
      };
    end
  end

  always_comb begin
    grange_limit_low_load = range_load || bounds_step;
    grange_limit_high_load = range_load || bounds_high_step;
    grange_limit_d = limit_page;
    if (bounds_step) begin
      grange_limit_d[BOUND_LOW_W-1:0] = limit_low[BOUND_LOW_W-1:0];
    end
    if (bounds_high_step) begin
      grange_limit_d[PN_W-1:BOUND_LOW_W] = {
        1'b0, limit_high[BOUND_HIGH_W-1:VPN_W-BOUND_LOW_W] != '0, limit_high[VPN_W-BOUND_LOW_W-1:0]
      };
    end
  end

  // The fill offset o1 + o2 of a VS+G search replaces the final G offset, low
  // half in BOUNDS_HIGH and high half in OFFSET_HIGH. The fill takes its offset
  // through a select, which keeps both offset registers off the fan-out of the
  // range TLB's 32 entries.
  always_comb begin
    grange_attr_load = 1'b0;
    grange_offset_low_load = 1'b0;
    grange_offset_high_load = 1'b0;
    grange_attr_d = {beat_data[PPN_W-1:0], beat_data[62:56]};
    if (attr_load) begin
      grange_attr_load = 1'b1;
      grange_offset_low_load = 1'b1;
      grange_offset_high_load = 1'b1;
    end else if (bounds_high_step) begin
      grange_offset_low_load = 1'b1;
      grange_attr_d.offset[ADD_LOW_W-1:0] = offset_low[ADD_LOW_W-1:0];
    end else if (offset_high_step) begin
      grange_offset_high_load = 1'b1;
      grange_attr_d.offset[PPN_W-1:ADD_LOW_W] = offset_high;
    end
  end

  cpt_clock_gate u_grange_base_low_gate (
      .clk      (clk),
      .enable   (grange_base_low_load),
      .gated_clk(grange_base_low_clk)
  );

  cpt_clock_gate u_grange_base_high_gate (
      .clk      (clk),
      .enable   (grange_base_high_load),
      .gated_clk(grange_base_high_clk)
  );

  cpt_clock_gate u_grange_limit_low_gate (
      .clk      (clk),
      .enable   (grange_limit_low_load),
      .gated_clk(grange_limit_low_clk)
  );

  cpt_clock_gate u_grange_limit_high_gate (
      .clk      (clk),
      .enable   (grange_limit_high_load),
      .gated_clk(grange_limit_high_clk)
  );

  cpt_clock_gate u_grange_attr_gate (
      .clk      (clk),
      .enable   (grange_attr_load),
      .gated_clk(grange_attr_clk)
  );

  cpt_clock_gate u_grange_offset_low_gate (
      .clk      (clk),
      .enable   (grange_offset_low_load),
      .gated_clk(grange_offset_low_clk)
  );

  cpt_clock_gate u_grange_offset_high_gate (
      .clk      (clk),
      .enable   (grange_offset_high_load),
      .gated_clk(grange_offset_high_clk)
  );

  always_ff @(posedge grange_base_low_clk) begin
    grange_base_low_q <= grange_base_d[BOUND_LOW_W-1:0];
  end

  always_ff @(posedge grange_base_high_clk) begin
    grange_base_high_q <= grange_base_d[PN_W-1:BOUND_LOW_W];
  end

  always_ff @(posedge grange_limit_low_clk) begin
    grange_limit_low_q <= grange_limit_d[BOUND_LOW_W-1:0];
  end

  always_ff @(posedge grange_limit_high_clk) begin
    grange_limit_high_q <= grange_limit_d[PN_W-1:BOUND_LOW_W];
  end

  assign grange_base_q  = {grange_base_high_q, grange_base_low_q};
  assign grange_limit_q = {grange_limit_high_q, grange_limit_low_q};

  always_ff @(posedge grange_attr_clk) begin
    grange_perm_q <= grange_attr_d.perm;
  end

  always_ff @(posedge grange_offset_low_clk) begin
    grange_offset_low_q <= grange_attr_d.offset[ADD_LOW_W-1:0];
  end

  always_ff @(posedge grange_offset_high_clk) begin
    grange_offset_high_q <= grange_attr_d.offset[PPN_W-1:ADD_LOW_W];
  end

  // Intersection with the VS descriptor
  always_comb begin
    clip_base = grange_base_q[VPN_W-1:0];
    if (grange_base_q[VPN_W] || clip_base < vs_span_base) begin
      clip_base = vs_span_base;
    end
    clip_limit = grange_limit_q[VPN_W-1:0];
    if (grange_limit_q[VPN_W] || clip_limit > vs_span_limit) begin
      clip_limit = vs_span_limit;
    end
  end

  // Fill offset o1 + o2
  assign offset_low = {1'b0, vs_offset[ADD_LOW_W-1:0]} + {1'b0, grange_offset[ADD_LOW_W-1:0]};
  assign offset_high = vs_offset[PPN_W-1:ADD_LOW_W] + grange_offset[PPN_W-1:ADD_LOW_W] +
      ADD_HIGH_W'(carry_offset_q);

  // Each low half's carry is taken every cycle. The operands of an add hold
  // through its high half, except the G offset that the fill offset replaces,
  // and its carry is read in the very next cycle.
  always_ff @(posedge clk) begin
    carry_offset_q <= offset_low[ADD_LOW_W];
    carry_base_q   <= base_low[BOUND_LOW_W];
    carry_limit_q  <= limit_low[BOUND_LOW_W];
  end

  // A VS node address inside the G range
  assign vs_node_in_range = grange_base_q <= vs_node_page && vs_node_page <= grange_limit_q;

  assign grange_offset = {grange_offset_high_q, grange_offset_low_q};
  assign grange_perm = grange_perm_q;

endmodule
