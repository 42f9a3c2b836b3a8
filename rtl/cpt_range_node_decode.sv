// Range node beat decode
//
// We check and decode one range-table node as its eight beats arrive, and
// keep only the node's flags, the child to follow and the previous page, so
// no node buffer is needed. Beat 0 is the header. An internal node has keys
// in beats 1 to 3 and children in 4 to 7, a leaf has descriptors in beats 1
// to 3 and 4 to 6 as base, limit and attributes.

module cpt_range_node_decode
  import cpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  burst_start,
    input logic                  beat_take,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic                  beat_err,
    input logic [      PN_W-1:0] key,

    output logic            header_leaf_q,
    output logic            found_q,
    output logic            malformed_q,
    output logic            axi_error_q,
    output logic            child_capture,
    output logic            descriptor_hit,
    output logic            attr_take,
    output logic [PN_W-1:0] prev_q
);

  localparam int unsigned BEAT_W = 3;

  logic [BEAT_W-1:0] beat_q;
  logic [1:0] header_count_q;
  logic [1:0] child_q;
  logic base_below_q;
  logic take_attr_q;
  logic prev_load;
  logic prev_clk;

  logic [PN_W-1:0] word_page;
  logic word_below_key;
  logic word_equals_key;
  logic word_above_prev;
  logic word_below_prev;
  logic header_beat;
  logic key_beat;
  logic child_beat;
  logic base_beat;
  logic limit_beat;
  logic attr_beat;
  logic word_used;
  logic word_malformed;
  logic header_bad_count;

  assign word_page = beat_data[PN_W-1:0];
  assign word_below_key = word_page < key;
  assign word_equals_key = word_page == key;
  assign word_above_prev = word_page > prev_q;
  assign word_below_prev = word_page < prev_q;

  assign header_beat = beat_q == '0;
  assign key_beat = !header_leaf_q && beat_q inside {3'd1, 3'd2, 3'd3};
  assign child_beat = !header_leaf_q && beat_q[2];
  assign base_beat = header_leaf_q && beat_q inside {3'd1, 3'd4};
  assign limit_beat = header_leaf_q && beat_q inside {3'd2, 3'd5};
  assign attr_beat = header_leaf_q && beat_q inside {3'd3, 3'd6};

  // Descriptor 1 of a leaf is used with a count of two, key k and child k of
  // an internal node with a count of k or more
  assign word_used = header_leaf_q ? !beat_q[2] || header_count_q == 2'd2 :
      beat_q[1:0] <= header_count_q;

  assign header_bad_count = beat_data[1] ?
      beat_data[3:2] inside {2'd0, 2'd3} : beat_data[3:2] == 2'd0;

  always_comb begin
    word_malformed = 1'b0;
    if (header_beat) begin
      word_malformed = !beat_data[0] || beat_data[63:4] != '0 || header_bad_count;
    end else if (word_used) begin
      if (key_beat) begin
        word_malformed = beat_data[63:PN_W] != '0 || (beat_q != 3'd1 && !word_above_prev);
      end else if (child_beat) begin
        word_malformed = beat_data[63:PA_W] != '0 || beat_data[5:0] != '0;
      end else if (base_beat) begin
        word_malformed = beat_data[63:PN_W] != '0;
      end else if (limit_beat) begin
        word_malformed = beat_data[63:PN_W] != '0 || word_below_prev;
      end else if (attr_beat) begin
        word_malformed = beat_data[63] || beat_data[55:PPN_W] != '0;
      end
    end
  end

  assign descriptor_hit = beat_take && limit_beat && word_used && base_below_q &&
      !word_below_key && !found_q;
  assign child_capture = beat_take && child_beat && beat_q[1:0] == child_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      header_leaf_q <= 1'b0;
      header_count_q <= '0;
      child_q <= '0;
      base_below_q <= 1'b0;
      found_q <= 1'b0;
      take_attr_q <= 1'b0;
      malformed_q <= 1'b0;
      axi_error_q <= 1'b0;
    end else if (burst_start) begin
      beat_q <= '0;
      header_leaf_q <= 1'b0;
      header_count_q <= '0;
      child_q <= '0;
      base_below_q <= 1'b0;
      found_q <= 1'b0;
      take_attr_q <= 1'b0;
      malformed_q <= 1'b0;
      axi_error_q <= 1'b0;
    end else if (beat_take) begin
      beat_q <= beat_q + 1'b1;
      malformed_q <= malformed_q || word_malformed;
      axi_error_q <= axi_error_q || beat_err;
      if (header_beat) begin
        header_leaf_q  <= beat_data[1];
        header_count_q <= beat_data[3:2];
      end
      if (key_beat && word_used && (word_below_key || word_equals_key)) begin
        child_q <= child_q + 1'b1;
      end
      if (base_beat) begin
        base_below_q <= word_below_key || word_equals_key;
      end
      if (limit_beat) begin
        take_attr_q <= descriptor_hit;
      end
      if (descriptor_hit) begin
        found_q <= 1'b1;
      end
    end
  end

  assign attr_take = beat_take && attr_beat && take_attr_q;

  // The previous key, or the base of the descriptor whose limit comes next
  assign prev_load = beat_take && (key_beat || base_beat);

  cpt_clock_gate u_prev_gate (
      .clk      (clk),
      .enable   (prev_load),
      .gated_clk(prev_clk)
  );

  always_ff @(posedge prev_clk) begin
    prev_q <= word_page;
  end

endmodule
