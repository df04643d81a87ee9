// Hit assertions in every nbk_matcher
bind nbk_matcher nbk_matcher_props u_matcher_props (
    .clk                (clk),
    .rst                (rst),
    .readout            (readout),
    .pre                (pre),
    .post               (post),
    .sync_load          (sync_load),
    .s_trig_valid       (s_trig_valid),
    .s_trig_id          (s_trig_id),
    .s_trig_time        (s_trig_time),
    .trig_accepted_event(trig_accepted_event),
    .s_rec_valid        (s_rec_valid),
    .s_rec_ready        (s_rec_ready),
    .s_rec_data         (s_rec_data),
    .m_evt_valid        (m_evt_valid),
    .m_evt_ready        (m_evt_ready),
    .m_evt_kind         (m_evt_kind),
    .m_evt_body         (m_evt_body),
    .pick_hit           (s4_valid_reg && !s4_stale_reg &&
                         (s4_data_reg[NBK_REC_KIND_HI:NBK_REC_KIND_LO] == NBK_REC_HIT)),
    .pick_match         (s4_match_reg),
    .pick_hot           (s4_pick_hot)
);
