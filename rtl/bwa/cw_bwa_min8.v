// Smallest of eight valid values; ties go to the lower index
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

  // Every pair is compared at once and each value checks its seven results,
  // so the path is one compare and an AND deep instead of three compares
  // and two multiplexers in a row.
  wire [16:0] value  [0:7];
  wire [ 7:0] beats  [1:7];
  wire [ 7:1] winner;

  assign value[0] = min_value0;
  assign value[1] = min_value1;
  assign value[2] = min_value2;
  assign value[3] = min_value3;
  assign value[4] = min_value4;
  assign value[5] = min_value5;
  assign value[6] = min_value6;
  assign value[7] = min_value7;

  // Value i beats value j when it is strictly smaller than a lower index and
  // no larger than a higher one. Index 0 is what remains when no other wins.
  genvar i, j;
  generate
    for (i = 1; i < 8; i = i + 1) begin : g_row
      for (j = 0; j < 8; j = j + 1) begin : g_column
        if (j < i) begin : g_lower
          assign beats[i][j] = !min_valid[j] || (value[i] < value[j]);
        end else if (j > i) begin : g_higher
          assign beats[i][j] = !min_valid[j] || (value[i] <= value[j]);
        end else begin : g_self
          assign beats[i][j] = min_valid[i];
        end
      end
      assign winner[i] = &beats[i];
    end
  endgenerate

  // one-hot to index
  assign min_any = |min_valid;
  assign min_index = {
    winner[4] | winner[5] | winner[6] | winner[7],
    winner[2] | winner[3] | winner[6] | winner[7],
    winner[1] | winner[3] | winner[5] | winner[7]
  };

endmodule
