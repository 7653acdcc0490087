// Port 2 shared by the anchor stream and the edit-distance reader.
module hsl_top_port2_chk (
    input logic clk,
    input logic rst_n,
    input logic pea_glb_req,
    input logic flt_glb_edit_req
);
  a_port2_one_requester :
  assert property (@(posedge clk) disable iff (!rst_n) !(pea_glb_req && flt_glb_edit_req));
endmodule

bind hsl_top hsl_top_port2_chk u_hsl_top_port2_chk (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .pea_glb_req     (pea_glb_req),
    .flt_glb_edit_req(flt_glb_edit_req)
);
