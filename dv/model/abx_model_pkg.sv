// Reference model DPI imports

package abx_model_pkg;

  // Model state and host memory image
  // build: 0 server, 1 edge, 2 small. directions: bit 0 reads, bit 1 writes.
  // Pass fixed-size unpacked arrays to open-array arguments (dynamic arrays fail in Verilator).
  import "DPI-C" function void abx_model_init(input int build);
  import "DPI-C" function void abx_model_mem_write(
    input longint address,
    input byte data
  );
  import "DPI-C" function void abx_model_mem_load(
    input longint address,
    input byte data[]
  );
  import "DPI-C" function byte abx_model_mem_read(input longint address);
  import "DPI-C" function void abx_model_mem_error(
    input longint address,
    input longint length,
    input int response,
    input int directions
  );
  import "DPI-C" function void abx_model_mem_clear_errors();

  // Queue registers and ring model
  import "DPI-C" function void abx_model_queue_config(
    input int queue_index,
    input longint desc_address,
    input longint avail_address,
    input longint used_address,
    input int size
  );
  import "DPI-C" function void abx_model_queue_reset(input int queue_index);
  import "DPI-C" function int abx_model_queue_step(input int queue_index);
  import "DPI-C" function void abx_model_queue_state(
    input int queue_index,
    output int last_avail,
    output int used_idx,
    output int needs_reset,
    output int fault_code,
    output longint fault_address
  );

  // One job and its expected result
  import "DPI-C" function int abx_model_run_job(
    input int queue_index,
    input int head
  );
  import "DPI-C" function void abx_model_job_result(
    output int code,
    output int detail,
    output longint fault_burst,
    output longint fault_beat,
    output int used_id,
    output int used_len
  );
  import "DPI-C" function int abx_model_job_status(
    output longint address,
    output byte data[],
    output byte known[]
  );
  import "DPI-C" function int abx_model_job_write_count();
  import "DPI-C" function void abx_model_job_write(
    input int index,
    output longint address,
    output int length
  );
  import "DPI-C" function int abx_model_job_write_data(
    input int index,
    input longint offset,
    output byte data[]
  );
  import "DPI-C" function byte abx_model_job_write_byte(
    input int index,
    input longint offset
  );
  import "DPI-C" function int abx_model_job_unspecified_count();
  import "DPI-C" function void abx_model_job_unspecified(
    input int index,
    output longint address,
    output longint length
  );
  import "DPI-C" function void abx_model_job_apply();

endpackage
