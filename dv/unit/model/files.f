dv/unit/model/tb.sv
