// ERROR UNIT
import "DPI-C" function void pm_err_journal(input int on);
import "DPI-C" function int pm_err_cqe(input int sqid, input int cid, input int status,
                                       input int dw0, input int phase, output int expect_status,
                                       output int expect_dw0);
import "DPI-C" function void pm_err_doorbell(input int qid, input int cq, input int value_error);
import "DPI-C" function void pm_err_event(input int dw0);
import "DPI-C" function void pm_err_unmask(input int event_type);
import "DPI-C" function void pm_err_shutdown();
import "DPI-C" function int pm_err_aborts_armed();
import "DPI-C" function int pm_err_aers_waiting();
import "DPI-C" function int pm_err_events_pending();
import "DPI-C" function int pm_err_log_count();
import "DPI-C" function int pm_err_log_match(input int entry[16]);
import "DPI-C" function void pm_err_log_unmatch();
import "DPI-C" function string pm_err_log_text();
