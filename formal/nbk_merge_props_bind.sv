// Merge order assertions in every nbk_merge
bind nbk_merge nbk_merge_props u_merge_props (
    .clk        (clk),
    .rst        (rst),
    .epoch      (epoch),
    .m_rec_valid(m_rec_valid),
    .m_rec_data (m_rec_data)
);
