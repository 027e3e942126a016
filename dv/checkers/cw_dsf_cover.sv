// Framer cover points: fragments at frame ends, key switches and DS_ENABLE writes, idle filler
module cw_dsf_cover (
    input logic clk,
    input logic rst_n,
    input logic header,
    input logic idle,
    input logic end_fill,
    input logic fits,
    input logic continued,
    input logic crypt,
    input logic key_slot,
    input logic previous_key_slot
);

  fragment_at_frame_end :
  cover property (@(posedge clk) disable iff (!rst_n) header && !idle && !fits);
  fragment_continued :
  cover property (@(posedge clk) disable iff (!rst_n) header && !idle && continued);
  fragment_across_key_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      header && !idle && continued && crypt && key_slot != previous_key_slot);

  // a frame whose fragments straddle a DS_ENABLE write
  logic previous_crypt;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) previous_crypt <= 1'b0;
    else if (header && !idle) previous_crypt <= crypt;
  end

  fragment_across_enable_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      header && !idle && continued && crypt != previous_crypt);
  // An item that ends exactly 8 bytes before the partition end leaves room for
  // an idle header of length 0 only. The framer always sends that as the end
  // fill, so we look for an end fill right after a whole item.
  logic whole_before;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) whole_before <= 1'b0;
    else if (header) whole_before <= !idle && fits;
  end

  idle_of_no_payload :
  cover property (@(posedge clk) disable iff (!rst_n) header && idle && end_fill && whole_before);
  end_fill_header :
  cover property (@(posedge clk) disable iff (!rst_n) header && idle && end_fill);
endmodule

bind cw_dsf_build cw_dsf_cover u_dsf_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .header           (dsf_state == DSF_ST_ITEM && dsf_issue_s0),
    .idle             (dsf_idle_s0),
    .end_fill         (dsf_end_fill_s0),
    .fits             (dsf_fits_s0),
    .continued        (dsf_frm_open),
    .crypt            (dsf_hdr_crypt_s0),
    .key_slot         (dsf_hdr_slot_s0),
    .previous_key_slot(dsf_item_key)
);
