import os

from jtp.model.jtp_model import BuildConfig
from tb.runner import JTP_FILE_LIST, JTP_PYTHON_PATH, JTP_TB_TOP, run

DEFAULT = BuildConfig(16, 6)
LINKS_8 = BuildConfig(8, 4)
TOP_K_8 = BuildConfig(16, 8)

# TARGET_RUN=full selects the long target measurements
FULL = os.environ.get("TARGET_RUN") == "full"


def run_jtp(module: str, testcase: str, config: BuildConfig = DEFAULT, seed: int = 1):
    run(
        module,
        "sch_jtp_tb_top",
        parameters=config.parameters(),
        file_list=JTP_FILE_LIST,
        extra_sources=[JTP_TB_TOP],
        seed=seed,
        testcase=testcase,
        python_path=JTP_PYTHON_PATH,
    )
