"""Every proof task as one test case."""

import pytest

from formal import run_task


@pytest.mark.parametrize("proof,task", run_task.all_tasks(),
                         ids=[f"{proof}-{task}" for proof, task in run_task.all_tasks()])
def test_formal(proof, task):
    status, log, seconds = run_task.run(proof, task)
    print(f"{proof} {task}: {status} in {seconds:.0f} s")
    assert status == "PASS", f"{proof} {task} ended {status}, see {log}"
