rtl/err/gsk_err_ctrl.sv
