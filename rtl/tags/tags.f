rtl/tags/nd_tags_table.v
rtl/tags/nd_tags_alloc.v
rtl/tags/nd_tags_hold.v
rtl/tags/nd_tags_dispatch.v
rtl/tags/nd_tags_event.v
rtl/tags/nd_tags_finish.v
rtl/tags/nd_tags_record.v
rtl/tags/nd_tags_join.v
rtl/tags/nd_tags_scan.v
rtl/tags/nd_tags_count.v
rtl/tags/nd_tags_func.v
rtl/tags/nd_tags.v
