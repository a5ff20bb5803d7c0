// Failing column extraction

module kl_mbist_extract
  import kl_mbist_pkg::*;
#(
    parameter int unsigned Columns = 34
) (
    input  logic [ Columns-1:0] fail_i,
    output logic [         1:0] count_o,
    output logic [ColWidth-1:0] col0_o,
    output logic [ColWidth-1:0] col1_o
);

  localparam int unsigned Levels = $clog2(Columns);
  localparam int unsigned Leaves = 1 << Levels;

  // Failing columns of one span, count saturated at 3
  typedef struct packed {
    logic [1:0]          count;
    logic [ColWidth-1:0] first;
    logic [ColWidth-1:0] second;
  } span_t;

  // Join two neighbouring spans, low columns first
  function automatic span_t join_spans(input span_t low, input span_t high);
    span_t       joined;
    logic  [2:0] sum;
    sum = {1'b0, low.count} + {1'b0, high.count};
    joined.count = sum[2] ? 2'd3 : sum[1:0];
    joined.first = (low.count == 2'd0) ? high.first : low.first;
    unique case (low.count)
      2'd0: joined.second = high.second;
      2'd1: joined.second = high.first;
      default: joined.second = low.second;
    endcase
    return joined;
  endfunction

  // Pad to a power of two
  logic  [Leaves-1:0] fail_padded;
  span_t [Leaves-1:0] leaf;

  assign fail_padded = Leaves'(fail_i);

  for (genvar c = 0; c < Leaves; c++) begin : gen_leaf
    assign leaf[c] = '{count: {1'b0, fail_padded[c]}, first: ColWidth'(c), second: ColWidth'(c)};
  end

  // Join pairs level by level, so the depth grows with the log of the width
  for (genvar level = 1; level <= Levels; level++) begin : gen_level
    localparam int unsigned Spans = Leaves >> level;
    span_t [Spans-1:0] span;
    for (genvar s = 0; s < Spans; s++) begin : gen_span
      if (level == 1) begin : gen_first
        assign span[s] = join_spans(leaf[2*s], leaf[2*s+1]);
      end else begin : gen_upper
        assign span[s] = join_spans(gen_level[level-1].span[2*s], gen_level[level-1].span[2*s+1]);
      end
    end
  end

  assign count_o = gen_level[Levels].span[0].count;
  assign col0_o  = gen_level[Levels].span[0].first;
  assign col1_o  = (count_o == 2'd1) ? col0_o : gen_level[Levels].span[0].second;

endmodule
