// Memory BIST controller checker binding

bind bdf_mbist_ctrl bdf_mbist_bus_checker #(
    .NUM_MEMS        (NUM_MEMS),
    .MBIST_ADDR_WIDTH(MBIST_ADDR_WIDTH)
) u_bus_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mb_active           (mb_active),
    .mbist_cmd_op        (mbist_cmd_op),
    .mbist_cmd_addr      (mbist_cmd_addr),
    .mbist_cmd_data      (mbist_cmd_data),
    .mbist_cmd_background(mbist_cmd_background),
    .mbist_cmd_element   (mbist_cmd_element),
    .mbist_cmd_pass      (mbist_cmd_pass),
    .mbist_cmd_repair    (mbist_cmd_repair),
    .mbist_mem_sel       (mbist_mem_sel),
    .mbist_chain_si      (mbist_chain_si)
);
