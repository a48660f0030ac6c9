rtl/tx/qh_tx.sv
