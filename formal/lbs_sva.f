formal/lbs_voq_props.sv
formal/lbs_mid_props.sv
formal/lbs_reasm_props.sv
formal/lbs_epoch_props.sv
formal/lbs_order_props.sv
formal/lbs_arrival_props.sv
formal/lbs_bvn_sel_ref.sv
formal/lbs_bvn_sel_props.sv
formal/lbs_cioq_arb_props.sv
