// Page-TLB valid bits of one row index
//
// The bits of every row of the ways that share a row index, in groups of four
// rows, each group behind its own clock gate. Stage 1 reads the group of its
// row into a copy, stage 2 changes its row in the copy, and the group is
// written back whole in the next cycle from a register, so that no bit needs
// an enable or next-state logic of its own and the wide write bus starts at a
// flop. CLEAR zeroes every group in one cycle and drops a pending write.

module cpt_page_tlb_valid
  import cpt_pkg::*;
#(
    parameter int unsigned WAYS = 3
) (
    input logic clk,
    input logic rst_n,

    // Stage 1 read
    input  logic [PTLB_SET_W-1:0] read_row,
    output logic [      WAYS-1:0] read_valid,

    // Stage 2 row and its change
    input  logic [PTLB_SET_W-1:0] row_s2,
    output logic [      WAYS-1:0] row_valid_s2,
    input  logic                  write_s2,
    input  logic [      WAYS-1:0] set_s2,
    input  logic [      WAYS-1:0] clear_s2,

    input logic clear_all
);

  localparam int unsigned GROUP_ROWS = 4;
  localparam int unsigned ROW_W = $clog2(GROUP_ROWS);
  localparam int unsigned GROUPS = PTLB_SETS / GROUP_ROWS;
  localparam int unsigned GROUP_IDX_W = PTLB_SET_W - ROW_W;

  typedef logic [GROUP_ROWS-1:0][WAYS-1:0] group_t;

  group_t                   stored        [GROUPS];
  group_t                   stored_group;
  group_t                   read_group;
  group_t                   copy_q;
  group_t                   change_group;
  logic   [GROUP_IDX_W-1:0] read_index;
  logic   [GROUP_IDX_W-1:0] change_index;
  logic   [      ROW_W-1:0] change_row;
  logic                     write_q;
  logic   [GROUP_IDX_W-1:0] write_index_q;
  group_t                   write_group_q;
  group_t                   write_data;

  // Hold every gate open in reset and for one cycle after it, with a write
  // value of zero. The bits then clear through their own clock as well, which
  // a simulation needs when rst_n is low from the start and has no edge.
  logic                     reset_clear_q;
  logic                     clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_clear_q <= 1'b1;
    end else begin
      reset_clear_q <= 1'b0;
    end
  end

  assign clear = clear_all || reset_clear_q;

  assign read_index = read_row[PTLB_SET_W-1:ROW_W];
  assign change_index = row_s2[PTLB_SET_W-1:ROW_W];
  assign change_row = row_s2[ROW_W-1:0];

  // Stage 1 read, with the write of this cycle
  assign stored_group = stored[read_index];
  assign read_group = (write_q && (write_index_q == read_index)) ? write_group_q : stored_group;
  assign read_valid = read_group[read_row[ROW_W-1:0]];

  // Stage 2 copy. A change of the same group in the read cycle goes into the
  // copy, so that the next change of the group cannot undo it.
  always_ff @(posedge clk) begin
    if (clear) begin
      copy_q <= '0;
    end else if (write_s2 && (change_index == read_index)) begin
      copy_q <= change_group;
    end else begin
      copy_q <= read_group;
    end
  end

  assign row_valid_s2 = copy_q[change_row];

  always_comb begin
    change_group = copy_q;
    change_group[change_row] = (copy_q[change_row] & ~clear_s2) | set_s2;
  end

  // Write register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= write_s2 && !clear;
    end
  end

  always_ff @(posedge clk) begin
    write_index_q <= change_index;
    write_group_q <= change_group;
  end

  assign write_data = clear ? '0 : write_group_q;

  // Groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic   group_clk;
    group_t valid_q;

    cpt_clock_gate u_gate (
        .clk      (clk),
        .enable   (clear || (write_q && (write_index_q == GROUP_IDX_W'(g)))),
        .gated_clk(group_clk)
    );

    always_ff @(posedge group_clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= write_data;
      end
    end

    assign stored[g] = valid_q;
  end

endmodule
