// Tag pipeline ports shared by the tag pipeline harnesses

// Leave open the outputs that no property reads, and tie off error injection
`define TP_UNWATCHED_CONNECT \
      .tp_wbb_look_valid_s1_o(), \
      .tp_wbb_look_line_s1_o (), \
      .tp_wbb_claim_o        (), \
      .tp_wbb_claim_line_o   (), \
      .tp_init_ack_o         (), \
      .tp_walk_valid_o       (), \
      .tp_walk_ways_o        (), \
      .tp_walk_dirty_o       (), \
      .tp_walk_tags_o        (), \
      .tp_walk_parts_o       (), \
      .tp_evt_valid_o        (), \
      .tp_evt_hit_o          (), \
      .tp_evt_part_o         (), \
      .tp_evt_fill_o         (), \
      .tp_evt_fill_part_o    (), \
      .tp_evt_drop_o         (), \
      .tp_evt_drop_part_o    (), \
      .tp_evt_move_o         (), \
      .tp_evt_move_part_o    (), \
      .tp_evt_lost_o         (), \
      .tp_ecc_valid_o        (), \
      .tp_ecc_double_o       (), \
      .tp_ecc_set_o          (), \
      .tp_ecc_way_o          (), \
      .tp_ecc_unfenced_o     (), \
      .tp_ecc_syndrome_o     (), \
      .tp_ecc_more_o         (), \
      .tp_fence_valid_o      (), \
      .tp_fence_set_o        (), \
      .tp_fence_way_o        (), \
      .tp_inject_i           (1'b0), \
      .tp_inject_ways_i      ({NUM_WAYS{1'b0}}), \
      .tp_inject_bit_a_i     ({INJ_BIT_W{1'b0}}), \
      .tp_inject_bit_b_i     ({INJ_BIT_W{1'b0}})
