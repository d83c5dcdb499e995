module atd_in_cond
  import atd_pkg::*;
#(
    parameter int unsigned LlrWidth = 8
) (
    input  logic        [   AxisLanes-1:0][AxisLaneWidth-1:0] lanes_i,
    input  logic signed [RescaleWidth-1:0]                    rescale_i,
    input  logic        [   AxisLanes-1:0]                    lane_mask_i,
    output logic        [   AxisLanes-1:0][     LlrWidth-1:0] llrs_o,
    output logic        [   AxisLanes-1:0]                    saturated_o,
    output logic        [   AxisLanes-1:0]                    erased_o
);

  // v * 8 needs three bits above the lane width
  localparam int unsigned ScaledWidth = AxisLaneWidth + 3;
  localparam int signed LlrMax = 2 ** (LlrWidth - 1) - 1;

  typedef logic signed [ScaledWidth-1:0] scaled_t;

  for (genvar lane = 0; lane < AxisLanes; lane++) begin : gen_lane
    scaled_t value;
    scaled_t scaled;
    logic high;
    logic low;

    assign value = scaled_t'($signed(lanes_i[lane]));

    // rescale, halves round up on the way down
    always_comb begin
      unique case (rescale_i)
        3'sd1:   scaled = value <<< 1;
        3'sd2:   scaled = value <<< 2;
        3'sd3:   scaled = value <<< 3;
        -3'sd1:  scaled = (value + scaled_t'(1)) >>> 1;
        -3'sd2:  scaled = (value + scaled_t'(2)) >>> 2;
        -3'sd3:  scaled = (value + scaled_t'(4)) >>> 3;
        default: scaled = value;
      endcase
    end

    // saturate to the stored width
    assign high = scaled > scaled_t'(LlrMax);
    assign low  = scaled < -scaled_t'(LlrMax);

    always_comb begin
      if (high) begin
        llrs_o[lane] = LlrWidth'(LlrMax);
      end else if (low) begin
        llrs_o[lane] = LlrWidth'(-LlrMax);
      end else begin
        llrs_o[lane] = scaled[LlrWidth-1:0];
      end
    end

    assign saturated_o[lane] = lane_mask_i[lane] && (high || low);
    assign erased_o[lane] = lane_mask_i[lane] && (lanes_i[lane] == '0);
  end

endmodule
