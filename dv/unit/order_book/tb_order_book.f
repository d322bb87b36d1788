dv/unit/order_book/book_model_pkg.sv
dv/unit/order_book/tb_order_book.sv
