dv/unit/model/tb_model.sv
