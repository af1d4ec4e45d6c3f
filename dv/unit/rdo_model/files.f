dv/unit/rdo_model/tb.sv
