dv/model/abj_model_ldpc_tb.sv
