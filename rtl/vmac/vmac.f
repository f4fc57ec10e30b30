rtl/vmac/gj_vmac_slot.sv
rtl/vmac/gj_vmac.sv
