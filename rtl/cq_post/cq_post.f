rtl/cq_post/cbg_cq_post_hold.sv
rtl/cq_post/cbg_cq_post_record.sv
rtl/cq_post/cbg_cq_post_queue.sv
rtl/cq_post/cbg_cq_post_irq.sv
rtl/cq_post/cbg_cq_post.sv
