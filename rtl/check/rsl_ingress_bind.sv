// Attach the ingress checker to every ingress channel
bind rsl_ingress rsl_ingress_chk u_ingress_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .adc_clk        (adc_clk),
    .adc_rst_n      (adc_rst_n),
    .wr_gray        (wr_gray),
    .rd_gray        (rd_gray),
    .ram_we         (ram_we),
    .wr_full        (wr_full),
    .wr_flushed_adc (wr_flushed_adc),
    .rd_pop         (rd_pop),
    .rd_release_now (rd_release_now),
    .rd_equalize    (rd_equalize),
    .rd_occupancy   (rd_occupancy),
    .rd_head_first  (rd_head_first),
    .head_word_first(ram_rdata[WORD_W-2]),
    .rd_released    (rd_released),
    .beat_valid     (beat.valid)
);
