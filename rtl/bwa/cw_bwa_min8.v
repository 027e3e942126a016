// Smallest of eight valid values as a three-level tree; ties go to the lower index
module cw_bwa_min8 (
    input  wire [ 7:0] min_valid,
    input  wire [16:0] min_value0,
    input  wire [16:0] min_value1,
    input  wire [16:0] min_value2,
    input  wire [16:0] min_value3,
    input  wire [16:0] min_value4,
    input  wire [16:0] min_value5,
    input  wire [16:0] min_value6,
    input  wire [16:0] min_value7,
    output wire        min_any,
    output wire [ 2:0] min_index
);

  wire [16:0] level1_value [0:3];
  wire [ 3:0] level1_valid;
  wire [ 3:0] level1_upper;
  wire [16:0] level2_value [0:1];
  wire [ 1:0] level2_valid;
  wire [ 1:0] level2_upper;
  wire [ 1:0] level2_index [0:1];
  wire        level3_upper;

  // pairs
  assign level1_upper[0] = min_valid[1] && (!min_valid[0] || (min_value1 < min_value0));
  assign level1_upper[1] = min_valid[3] && (!min_valid[2] || (min_value3 < min_value2));
  assign level1_upper[2] = min_valid[5] && (!min_valid[4] || (min_value5 < min_value4));
  assign level1_upper[3] = min_valid[7] && (!min_valid[6] || (min_value7 < min_value6));
  assign level1_value[0] = level1_upper[0] ? min_value1 : min_value0;
  assign level1_value[1] = level1_upper[1] ? min_value3 : min_value2;
  assign level1_value[2] = level1_upper[2] ? min_value5 : min_value4;
  assign level1_value[3] = level1_upper[3] ? min_value7 : min_value6;
  assign level1_valid = {|min_valid[7:6], |min_valid[5:4], |min_valid[3:2], |min_valid[1:0]};

  // quads
  assign level2_upper[0] = level1_valid[1] &&
      (!level1_valid[0] || (level1_value[1] < level1_value[0]));
  assign level2_upper[1] = level1_valid[3] &&
      (!level1_valid[2] || (level1_value[3] < level1_value[2]));
  assign level2_value[0] = level2_upper[0] ? level1_value[1] : level1_value[0];
  assign level2_value[1] = level2_upper[1] ? level1_value[3] : level1_value[2];
  assign level2_valid = {|level1_valid[3:2], |level1_valid[1:0]};
  assign level2_index[0] = level2_upper[0] ? {1'b1, level1_upper[1]} : {1'b0, level1_upper[0]};
  assign level2_index[1] = level2_upper[1] ? {1'b1, level1_upper[3]} : {1'b0, level1_upper[2]};

  // final
  assign level3_upper = level2_valid[1] &&
      (!level2_valid[0] || (level2_value[1] < level2_value[0]));
  assign min_any = |min_valid;
  assign min_index = level3_upper ? {1'b1, level2_index[1]} : {1'b0, level2_index[0]};

endmodule
