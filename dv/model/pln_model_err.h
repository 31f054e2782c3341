#ifndef PLN_MODEL_ERR_H
#define PLN_MODEL_ERR_H

/* ERROR UNIT STATUSES */
#define PM_ABORT_REQUESTED PM_ST(0, 0x07)
#define PM_ABORT_LIMIT (PM_DNR | PM_ST(1, 0x03))
#define PM_AER_LIMIT (PM_DNR | PM_ST(1, 0x05))

/* Asynchronous event of an invalid doorbell: type Error Status, log page
 * Error Information, information 00h (register) or 01h (value). */
#define PM_EVENT_DOORBELL_REGISTER 0x00010000
#define PM_EVENT_DOORBELL_VALUE 0x00010100

#ifdef __cplusplus
extern "C" {
#endif

/* While on, every command that pm_submit executes keeps the host and media
 * bytes it changed, so that they can be restored if the command turns out
 * aborted. Tests that abort data commands turn it on. */
void pm_err_journal(int on);

/* Called for every CQE in the order the host reaps it. Returns 1 when the
 * model knows the command and sets the status and DW0 that the controller
 * must report, choosing between the legal outcomes of an order-free race
 * (an Abort and its target). Returns 0 for a command the model never saw.
 * phase is the CQE's phase tag, kept for the error log. */
int pm_err_cqe(int sqid, int cid, int status, int dw0, int phase, int *expect_status,
               int *expect_dw0);

/* The controller has taken an invalid doorbell write to queue qid (cq 1 for
 * a CQ head doorbell), value_error 0 for a queue that does not exist and 1
 * for an invalid value. */
void pm_err_doorbell(int qid, int cq, int value_error);

/* Firmware wrote dw0 to AER_EVENT, or a type to AER_UNMASK. */
void pm_err_event(int dw0);
void pm_err_unmask(int type);

/* Shutdown stopped fetching: armed Aborts must now report not aborted, and
 * no event completes a request any more. */
void pm_err_shutdown(void);

/* Counts the testbench needs to place its stimulus. */
int pm_err_aborts_armed(void);
int pm_err_aers_waiting(void);
int pm_err_events_pending(void);

/* ERROR LOG
 * pm_err_log_count() is the number of entries added so far (the error count
 * of the newest). pm_err_log_match() takes the 16 dwords of an entry read
 * through ERROR_LOG and returns the index of the error it records (0 for the
 * first error), or -1 when no error that has not been matched yet has the
 * same fields. pm_err_log_unmatch() starts a new reading of the ring, and
 * pm_err_log_text() describes the last mismatch. */
int pm_err_log_count(void);
int pm_err_log_match(const int entry[16]);
void pm_err_log_unmatch(void);
const char *pm_err_log_text(void);

#ifdef __cplusplus
}
#endif

#endif
