-f rtl/crw_hn.f
-f dv/models/models.f
dv/tb/crw_slice_props.sv
dv/tb/crw_slice_err_props.sv
