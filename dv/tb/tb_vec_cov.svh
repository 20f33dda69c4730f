// ============================================================================
// tb_vec_cov.svh : cover points of the vector reduce atomics
// ============================================================================

c_vec_held_96 : cover property (@(posedge clk) rst_n && vec_limit_seen);
c_vec_lane_qnan32 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_QNAN32]);
c_vec_lane_snan32 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_SNAN32]);
c_vec_lane_negnan32 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_NEGNAN32]);
c_vec_lane_qnan16 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_QNAN16]);
c_vec_lane_snan16 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_SNAN16]);
c_vec_lane_negnan16 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_NEGNAN16]);
c_vec_lane_sub16 : cover property (@(posedge clk) rst_n && vec_class_seen[VCOV_SUB16]);
