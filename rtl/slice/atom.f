rtl/slice/crw_atom.sv
