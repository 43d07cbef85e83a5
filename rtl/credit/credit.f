rtl/credit/gys_credit_tx.sv
rtl/credit/gys_credit_rx.sv
rtl/credit/gys_credit_req.sv
rtl/credit/gys_credit_sent_hold.sv
rtl/credit/gys_credit.sv
