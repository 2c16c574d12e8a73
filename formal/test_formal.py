"""Every proof task as one test case."""

import pytest

from formal import run_task


def cases():
    """Return every task, with the known failures marked."""
    for proof, task in run_task.all_tasks():
        name = f"{proof}-{task}"
        reason = run_task.KNOWN_FAILURES.get(name)
        marks = [pytest.mark.xfail(reason=reason, strict=True)] if reason else []
        yield pytest.param(proof, task, id=name, marks=marks)


@pytest.mark.parametrize("proof,task", list(cases()))
def test_formal(proof, task):
    status, log, seconds, cpu = run_task.run(proof, task)
    print(f"{proof} {task}: {status} in {seconds:.0f} s ({cpu:.0f} CPU s)")
    assert status == "PASS", f"{proof} {task} ended {status}, see {log}"
