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

  // Failing columns of one span
  // The flags are set when the span holds at least one, two or three failing
  // columns.
  typedef struct packed {
    logic                one;
    logic                two;
    logic                three;
    logic [ColWidth-1:0] first;
    logic [ColWidth-1:0] second;
  } span_t;

  // Join two neighbouring spans, low columns first
  function automatic span_t join_spans(input span_t low, input span_t high);
    span_t joined;
    joined.one   = low.one || high.one;
    joined.two   = low.two || high.two || (low.one && high.one);
    joined.three = low.three || high.three || (low.two && high.one) || (low.one && high.two);
    joined.first = low.one ? low.first : high.first;
    if (low.two) begin
      joined.second = low.second;
    end else if (low.one) begin
      joined.second = high.first;
    end else begin
      joined.second = high.second;
    end
    return joined;
  endfunction

  // Pad to a power of two
  logic  [Leaves-1:0] fail_padded;
  span_t [Leaves-1:0] leaf;
  span_t              total;

  assign fail_padded = Leaves'(fail_i);

  for (genvar c = 0; c < Leaves; c++) begin : gen_leaf
    assign leaf[c] = '{
            one: fail_padded[c],
            two: 1'b0,
            three: 1'b0,
            first: ColWidth'(c),
            second: ColWidth'(c)
        };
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

  // Count up to three and repeat a lone column
  assign total   = gen_level[Levels].span[0];
  assign count_o = {total.two, total.three || (total.one && !total.two)};
  assign col0_o  = total.first;
  assign col1_o  = total.two ? total.second : total.first;

endmodule
