rtl/tx/qh_tx_pkg.sv
rtl/tx/qh_tx_fence.sv
rtl/tx/qh_tx_item.sv
rtl/tx/qh_tx_admit.sv
rtl/tx/qh_tx_seg.sv
rtl/tx/qh_tx_rtx.sv
rtl/tx/qh_tx_rsp.sv
rtl/tx/qh_tx_slots.sv
rtl/tx/qh_tx_stage.sv
rtl/tx/qh_tx_fetch.sv
rtl/tx/qh_tx_realign.sv
rtl/tx/qh_tx_frame.sv
rtl/tx/qh_tx_pace.sv
rtl/tx/qh_tx_launch.sv
rtl/tx/qh_tx.sv
